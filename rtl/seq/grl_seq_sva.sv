module grl_seq_sva
  import grl_pkg::*;
  import grl_seq_pkg::*;
#(
    parameter int unsigned STREAMS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                 hif_seq_job_valid,
    input seq_job_t             hif_seq_job,
    input logic                 seq_hif_job_ready,
    input logic                 hif_seq_abort_valid,
    input logic     [TAG_W-1:0] hif_seq_abort_tag,
    input logic                 seq_hif_cpl_valid,
    input cpl_req_t             seq_hif_cpl,
    input logic                 hif_seq_cpl_ready,

    input page_cfg_t [PAGE_TYPES-1:0] hif_seq_page_cfg,

    input logic        [STREAMS-1:0] seq_comb_sense_valid,
    input sense_req_t  [STREAMS-1:0] seq_comb_sense,
    input logic        [STREAMS-1:0] comb_seq_sense_ready,
    input logic        [STREAMS-1:0] comb_seq_done_valid,
    input sense_done_t [STREAMS-1:0] comb_seq_done,

    input logic                   seq_disp_outbuf_valid,
    input outbuf_cmd_t            seq_disp_outbuf,
    input logic                   disp_seq_outbuf_ready,
    input logic        [TAGS-1:0] disp_seq_tag_busy,

    input logic [STREAMS-1:0] comb_seq_fault,
    input logic [STREAMS-1:0] seq_hif_fault,
    input logic [STREAMS-1:0] seq_hif_caught,

    // internal events and table, read only for their tags and marks
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_entry_t  [   TAGS-1:0] entry,
    input logic                      job_valid_s1,
    input seq_job_t                  job_s1,
    input logic                      abort_valid_s1,
    input logic        [  TAG_W-1:0] abort_tag_s1,
    input logic        [STREAMS-1:0] done_valid_s1,
    input sense_done_t [STREAMS-1:0] done_s1,
    input logic                      decode_valid_s1,
    input decode_res_t               decode_s1,
    input logic                      check_valid_s1,
    input check_res_t                check_s1,
    input logic                      wr_done_valid_s1,
    input wr_done_t                  wr_done_s1
    /* verilator lint_on UNUSEDSIGNAL */
);

  // handshakes
  grl_hs_sva #(
      .WIDTH($bits(seq_job_t))
  ) u_job_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (hif_seq_job_valid),
      .ready  (seq_hif_job_ready),
      .payload(hif_seq_job)
  );

  grl_hs_sva #(
      .WIDTH($bits(cpl_req_t))
  ) u_cpl_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (seq_hif_cpl_valid),
      .ready  (hif_seq_cpl_ready),
      .payload(seq_hif_cpl)
  );

  grl_hs_sva #(
      .WIDTH($bits(outbuf_cmd_t))
  ) u_outbuf_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (seq_disp_outbuf_valid),
      .ready  (disp_seq_outbuf_ready),
      .payload(seq_disp_outbuf)
  );


  // shadow of every tag, kept from the ports alone
  logic job_fire;
  logic cpl_fire;
  logic [TAGS-1:0] in_flight_q;
  logic [BUDGET_W-1:0] budget_q[TAGS];
  logic [7:0] issued_q[TAGS];
  logic [7:0] outstanding_q[TAGS];
  logic [TAGS-1:0] issue_now;
  logic [TAGS-1:0] done_now;

  assign job_fire = hif_seq_job_valid && seq_hif_job_ready;
  assign cpl_fire = seq_hif_cpl_valid && hif_seq_cpl_ready;

  always_comb begin
    issue_now = '0;
    done_now  = '0;
    for (int unsigned stream = 0; stream < STREAMS; stream++) begin
      if (seq_comb_sense_valid[stream] && comb_seq_sense_ready[stream]) begin
        issue_now[seq_comb_sense[stream].req.tag] = 1'b1;
      end
      if (comb_seq_done_valid[stream]) begin
        done_now[comb_seq_done[stream].tag] = 1'b1;
      end
    end
  end

  // the shadow resets like the design, and disable iff samples the same reset
  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        issued_q[tag] <= '0;
        outstanding_q[tag] <= '0;
        budget_q[tag] <= '0;
      end
    end else begin
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        outstanding_q[tag] <= outstanding_q[tag] + 8'(issue_now[tag]) - 8'(done_now[tag]);
        if (issue_now[tag]) begin
          issued_q[tag] <= issued_q[tag] + 1'b1;
        end
      end
      if (cpl_fire) begin
        in_flight_q[seq_hif_cpl.tag] <= 1'b0;
      end
      if (job_fire) begin
        in_flight_q[hif_seq_job.tag] <= 1'b1;
        issued_q[hif_seq_job.tag] <= '0;
        budget_q[hif_seq_job.tag] <= hif_seq_job.budget;
      end
    end
  end

  // admission and completion
  admit_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) job_fire |-> !in_flight_q[hif_seq_job.tag]);

  admit_budget_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) job_fire |-> hif_seq_job.budget != '0);

  admit_retries_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_fire |-> hif_seq_job.retries <= RETRY_W'(RETRY_MAX));

  // the host interface drops an abort once the completion is offered
  abort_before_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
    hif_seq_abort_valid |-> in_flight_q[hif_seq_abort_tag]
                            && !(seq_hif_cpl_valid && seq_hif_cpl.tag == hif_seq_abort_tag));

  complete_once :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_fire |-> in_flight_q[seq_hif_cpl.tag]);

  complete_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_fire |-> outstanding_q[seq_hif_cpl.tag] == '0 && !issue_now[seq_hif_cpl.tag]
                 && !disp_seq_tag_busy[seq_hif_cpl.tag]);

  // the host interface holds an abort for a just accepted job and relies on this margin
  localparam int unsigned CPL_MARGIN = 3;

  logic [CPL_MARGIN-1:0] accepted_q;
  logic [CPL_MARGIN-1:0][TAG_W-1:0] accepted_tag_q;
  logic early_completion;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
      accepted_tag_q <= '0;
    end else begin
      accepted_q <= {accepted_q[CPL_MARGIN-2:0], job_fire};
      accepted_tag_q <= {accepted_tag_q[CPL_MARGIN-2:0], hif_seq_job.tag};
    end
  end

  always_comb begin
    early_completion = 1'b0;
    for (int unsigned age = 0; age < CPL_MARGIN; age++) begin
      if (accepted_q[age] && accepted_tag_q[age] == seq_hif_cpl.tag) begin
        early_completion = seq_hif_cpl_valid;
      end
    end
  end

  no_completion_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) !early_completion);

  complete_senses_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_fire |-> seq_hif_cpl.senses == issued_q[seq_hif_cpl.tag]);

  // senses
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_sense
    sense_for_job_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_comb_sense_valid[stream] |-> in_flight_q[seq_comb_sense[stream].req.tag]);

    sense_on_own_stream :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_comb_sense_valid[stream]
      |-> entry[seq_comb_sense[stream].req.tag].stream == STREAM_W'(stream));

    done_for_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
      comb_seq_done_valid[stream] |-> outstanding_q[comb_seq_done[stream].tag] != '0);

    // 7- and 15-sense groups exist only in the enterprise build
    sense_group_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_comb_sense_valid[stream]
      |-> (seq_comb_sense[stream].is_soft
           ? ((seq_comb_sense[stream].req.group_size == GROUP_NARROW)
              || ((STREAMS > 1) && (seq_comb_sense[stream].req.group_size
                                    inside {GROUP_WIDE, GROUP_WIDEST})))
           : (seq_comb_sense[stream].req.group_size == GROUP_HARD))
          && (seq_comb_sense[stream].req.position < seq_comb_sense[stream].req.group_size));

    // the senses of a group leave back to back in position order
    logic open_q;
    logic [TAG_W-1:0] open_tag_q;
    logic [SENSE_POS_W-1:0] open_next_q;
    logic sense_fire;

    assign sense_fire = seq_comb_sense_valid[stream] && comb_seq_sense_ready[stream];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q <= 1'b0;
        open_tag_q <= '0;
        open_next_q <= '0;
      end else if (seq_hif_fault[stream]) begin
        open_q <= 1'b0;
      end else if (sense_fire) begin
        open_q <= seq_comb_sense[stream].req.position + 1'b1
                  != seq_comb_sense[stream].req.group_size;
        open_tag_q <= seq_comb_sense[stream].req.tag;
        open_next_q <= seq_comb_sense[stream].req.position + 1'b1;
      end
    end

    group_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_comb_sense_valid[stream] && !seq_hif_fault[stream]
      |-> (open_q ? (seq_comb_sense[stream].req.tag == open_tag_q
                     && seq_comb_sense[stream].req.position == open_next_q)
                  : (seq_comb_sense[stream].req.position == '0)));

    // a job never completes with part of a group requested, unless its stream timed out
    group_whole :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_hif_cpl_valid && open_q && !seq_hif_fault[stream] |-> seq_hif_cpl.tag != open_tag_q);

    done_event_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_s1[stream] |-> entry[done_s1[stream].tag].outstanding != '0
                                && entry[done_s1[stream].tag].stream == STREAM_W'(stream));

    // 15-sense offsets
    // the step is the one of the cycle before the center request appears, when the request
    // stage took it
    sense_req_t request;
    logic request_new;
    logic offered_q;
    logic taken_q;
    logic [PAGE_TYPES-1:0][VOFFSET_W-1:0] widest_step_q;
    logic [VOFFSET_W-1:0] widest_center_q;
    logic [VOFFSET_W-1:0] widest_group_step_q;
    logic widest_side;
    int widest_sum;
    logic [VOFFSET_W-1:0] widest_expected;

    assign request = seq_comb_sense[stream];
    assign request_new = seq_comb_sense_valid[stream] && (!offered_q || taken_q);
    assign widest_side = request.req.position[0];

    always_comb begin
      int distance;
      distance = int'((request.req.position + 1'b1) >> 1) * int'(widest_group_step_q);
      widest_sum = widest_side ? int'(signed'(widest_center_q)) + distance
                               : int'(signed'(widest_center_q)) - distance;
      if (widest_sum > 127) begin
        widest_expected = VOFFSET_W'(127);
      end else if (widest_sum < -128) begin
        widest_expected = VOFFSET_W'(-128);
      end else begin
        widest_expected = VOFFSET_W'(widest_sum);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offered_q <= 1'b0;
        taken_q <= 1'b0;
        widest_step_q <= '0;
        widest_center_q <= '0;
        widest_group_step_q <= '0;
      end else begin
        offered_q <= seq_comb_sense_valid[stream];
        taken_q   <= sense_fire;
        for (int unsigned page = 0; page < PAGE_TYPES; page++) begin
          widest_step_q[page] <= hif_seq_page_cfg[page].widest_step;
        end
        if (request_new && request.is_soft && (request.req.position == '0)) begin
          widest_center_q <= request.req.voffset;
          widest_group_step_q <= widest_step_q[request.req.page_type];
        end
      end
    end

    sense_widest_offset :
    assert property (@(posedge clk) disable iff (!rst_n)
      request_new && request.is_soft && (request.req.group_size == GROUP_WIDEST)
      && (request.req.position != '0) |-> request.req.voffset == widest_expected);

    cover_seq_offset_saturated :
    cover property (@(posedge clk) disable iff (!rst_n)
      sense_fire && request.is_soft && (request.req.group_size == GROUP_WIDEST)
      && (request.req.position != '0) && ((widest_sum > 127) || (widest_sum < -128)));
  end

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag
    senses_within_budget :
    assert property (@(posedge clk) disable iff (!rst_n) issued_q[tag] <= 8'(budget_q[tag]));

    outstanding_not_negative :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(done_now[tag] && outstanding_q[tag] == '0 && !issue_now[tag]));

    table_used_within_budget :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry[tag].phase != PHASE_FREE |-> entry[tag].used <= entry[tag].budget);

    table_outstanding_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) entry[tag].outstanding != '1);

    // width of the soft read, after the hard steps or at the start
    cover_seq_width_widest :
    cover property (@(posedge clk) disable iff (!rst_n)
      entry[tag].phase == PHASE_DECIDE
      ##1 entry[tag].phase == PHASE_SENSE && entry[tag].is_soft
          && entry[tag].group_size == GROUP_WIDEST);

    cover_seq_width_fallback :
    cover property (@(posedge clk) disable iff (!rst_n)
      entry[tag].phase == PHASE_DECIDE
      && entry[tag].best_weight > hif_seq_page_cfg[entry[tag].page_type].widest_threshold
      && entry[tag].budget - entry[tag].used < NEED_WIDEST
      ##1 entry[tag].phase == PHASE_SENSE && entry[tag].is_soft
          && entry[tag].group_size == GROUP_WIDE);

    cover_seq_start_widest :
    cover property (@(posedge clk) disable iff (!rst_n)
      job_valid_s1 && job_s1.tag == TAG_W'(tag) && job_s1.flag_start_soft
      && job_s1.flag_soft_widest
      ##1 entry[tag].phase == PHASE_SENSE && entry[tag].group_size == GROUP_WIDEST);

    cover_seq_start_fallback :
    cover property (@(posedge clk) disable iff (!rst_n)
      job_valid_s1 && job_s1.tag == TAG_W'(tag) && job_s1.flag_start_soft
      && job_s1.flag_soft_widest
      ##1 entry[tag].phase == PHASE_SENSE && entry[tag].group_size != GROUP_WIDEST);

    cover_seq_start_fallback_wide :
    cover property (@(posedge clk) disable iff (!rst_n)
      job_valid_s1 && job_s1.tag == TAG_W'(tag) && job_s1.flag_start_soft
      && job_s1.flag_soft_widest
      ##1 entry[tag].phase == PHASE_SENSE && entry[tag].group_size == GROUP_WIDE);

    // fallbacks to 3 senses, built in the enterprise build alone because the client build reads
    // 3 senses whatever the budget
    if (STREAMS > 1) begin : g_narrow
      cover_seq_width_fallback_narrow :
      cover property (@(posedge clk) disable iff (!rst_n)
        entry[tag].phase == PHASE_DECIDE
        && entry[tag].best_weight > hif_seq_page_cfg[entry[tag].page_type].widest_threshold
        && entry[tag].budget - entry[tag].used < NEED_WIDE
        ##1 entry[tag].phase == PHASE_SENSE && entry[tag].is_soft
            && entry[tag].group_size == GROUP_NARROW);

      cover_seq_wide_fallback :
      cover property (@(posedge clk) disable iff (!rst_n)
        entry[tag].phase == PHASE_DECIDE
        && entry[tag].best_weight > hif_seq_page_cfg[entry[tag].page_type].wide_threshold
        && entry[tag].best_weight <= hif_seq_page_cfg[entry[tag].page_type].widest_threshold
        && entry[tag].budget - entry[tag].used < NEED_WIDE
        ##1 entry[tag].phase == PHASE_SENSE && entry[tag].is_soft
            && entry[tag].group_size == GROUP_NARROW);

      cover_seq_start_fallback_narrow :
      cover property (@(posedge clk) disable iff (!rst_n)
        job_valid_s1 && job_s1.tag == TAG_W'(tag) && job_s1.flag_start_soft
        && job_s1.flag_soft_widest
        ##1 entry[tag].phase == PHASE_SENSE && entry[tag].group_size == GROUP_NARROW);
    end

    free_entry_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry[tag].phase == PHASE_FREE |-> !in_flight_q[tag] || ($past(
        job_fire
    ) && $past(
        hif_seq_job.tag
    ) == TAG_W'(tag)));
  end

  // every event lands on an entry that expects it
  admit_event_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid_s1 |-> entry[job_s1.tag].phase == PHASE_FREE);

  abort_event_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_valid_s1 |-> entry[abort_tag_s1].phase != PHASE_FREE);

  decode_event_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    decode_valid_s1 |-> entry[decode_s1.tag].phase == PHASE_DECODE
                        || ((entry[decode_s1.tag].phase inside {PHASE_DRAIN, PHASE_CPL})
                            && (entry[decode_s1.tag].aborted || entry[decode_s1.tag].nand_error)));

  check_event_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid_s1 |-> entry[check_s1.tag].phase == PHASE_CHECK
                       || ((entry[check_s1.tag].phase == PHASE_DRAIN)
                           && !entry[check_s1.tag].outbuf_pending
                           && !entry[check_s1.tag].write_pending));

  wr_done_event_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_done_valid_s1 |-> entry[wr_done_s1.tag].write_pending);

  // outcomes
  discarded_only_when_stopping :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_fire && entry[seq_hif_cpl.tag].discarded
    |-> seq_hif_cpl.status inside {ST_ABORTED, ST_NAND_ERROR});

  outbuf_for_checked_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_disp_outbuf_valid |-> in_flight_q[seq_disp_outbuf.tag]);

  // time-out
  // a sense offered to the combiner is withdrawn only while its stream is in fault, or when it
  // is a group's first sense and its job is aborted, because that job is still waiting to sense
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_fault
    logic [TAG_W-1:0] offered_tag;
    logic withdrawn;

    assign offered_tag = seq_comb_sense[stream].req.tag;
    assign withdrawn = (seq_comb_sense[stream].req.position == '0)
                       && (entry[offered_tag].aborted
                           || (abort_valid_s1 && (abort_tag_s1 == offered_tag))
                           || (hif_seq_abort_valid && (hif_seq_abort_tag == offered_tag)));

    sense_held_until_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_comb_sense_valid[stream] && !comb_seq_sense_ready[stream] && !seq_hif_fault[stream]
      && !withdrawn |=> seq_comb_sense_valid[stream]);

    sense_stable_until_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_comb_sense_valid[stream] && !comb_seq_sense_ready[stream] && !seq_hif_fault[stream]
      |=> $stable(
        seq_comb_sense[stream]
    ));

    sense_valid_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(seq_comb_sense_valid[stream]));

    sense_known_when_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_comb_sense_valid[stream] |-> !$isunknown(
        seq_comb_sense[stream]
    ));

    fault_seen_after_combiner :
    assert property (@(posedge clk) disable iff (!rst_n) seq_hif_fault[stream] == $past(
        comb_seq_fault[stream]
    ));

    caught_only_in_fault :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_hif_caught[stream] |-> comb_seq_fault[stream] && seq_hif_fault[stream]);

    no_sense_in_fault :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_hif_fault[stream] |-> !(seq_comb_sense_valid[stream] && comb_seq_sense_ready[stream]));

    fault_left_with_nothing_caught :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        comb_seq_fault[stream]
    ) |-> !$past(
        seq_hif_caught[stream]
    ));

    cover_seq_fault_caught :
    cover property (@(posedge clk) disable iff (!rst_n)
      seq_hif_fault[stream] && seq_hif_caught[stream]);
  end

  caught_job_error_or_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_fire && entry[seq_hif_cpl.tag].caught
    |-> seq_hif_cpl.status inside {ST_ABORTED, ST_NAND_ERROR});

  cover_seq_fault_aborted :
  cover property (@(posedge clk) disable iff (!rst_n)
    cpl_fire && entry[seq_hif_cpl.tag].caught && seq_hif_cpl.status == ST_ABORTED);

  // cover points
  cover_seq_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && seq_hif_cpl.status == ST_OK);

  cover_seq_status_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && seq_hif_cpl.status == ST_UNCORRECTABLE);

  cover_seq_status_check_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && seq_hif_cpl.status == ST_CHECK_MISMATCH);

  cover_seq_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && seq_hif_cpl.status == ST_ABORTED);

  cover_seq_status_nand_error :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && seq_hif_cpl.status == ST_NAND_ERROR);

  cover_seq_status_host_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && seq_hif_cpl.status == ST_HOST_WRITE_ERR);

  cover_seq_retry_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
    cpl_fire && seq_hif_cpl.status == ST_OK
    && seq_hif_cpl.step != STEP_DEFAULT && seq_hif_cpl.step != STEP_SOFT);

  cover_seq_soft_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
    cpl_fire && seq_hif_cpl.status == ST_OK && seq_hif_cpl.step == STEP_SOFT);

  cover_seq_start_soft :
  cover property (@(posedge clk) disable iff (!rst_n) job_fire && hif_seq_job.flag_start_soft);

  cover_seq_stop_default :
  cover property (@(posedge clk) disable iff (!rst_n) job_fire && hif_seq_job.flag_stop_default);

  cover_seq_abort_sense :
  cover property (@(posedge clk) disable iff (!rst_n)
    hif_seq_abort_valid && entry[hif_seq_abort_tag].phase == PHASE_SENSE);

  cover_seq_abort_decode :
  cover property (@(posedge clk) disable iff (!rst_n)
    hif_seq_abort_valid && entry[hif_seq_abort_tag].phase == PHASE_DECODE);

  cover_seq_abort_check :
  cover property (@(posedge clk) disable iff (!rst_n)
    hif_seq_abort_valid && entry[hif_seq_abort_tag].phase == PHASE_CHECK);

  cover_seq_abort_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
    hif_seq_abort_valid && entry[hif_seq_abort_tag].phase == PHASE_DRAIN);

  cover_seq_abort_soft_sense :
  cover property (@(posedge clk) disable iff (!rst_n)
    hif_seq_abort_valid && entry[hif_seq_abort_tag].phase == PHASE_SENSE
    && entry[hif_seq_abort_tag].is_soft);

  cover_seq_cpl_stall :
  cover property (@(posedge clk) disable iff (!rst_n) seq_hif_cpl_valid && !hif_seq_cpl_ready);

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_cover_stream
    cover_seq_soft_group_3 :
    cover property (@(posedge clk) disable iff (!rst_n)
      seq_comb_sense_valid[stream] && comb_seq_sense_ready[stream]
      && seq_comb_sense[stream].is_soft && seq_comb_sense[stream].req.group_size == 3);

    cover_seq_soft_group_7 :
    cover property (@(posedge clk) disable iff (!rst_n)
      seq_comb_sense_valid[stream] && comb_seq_sense_ready[stream]
      && seq_comb_sense[stream].is_soft && seq_comb_sense[stream].req.group_size == 7);

    cover_seq_soft_group_15 :
    cover property (@(posedge clk) disable iff (!rst_n)
      seq_comb_sense_valid[stream] && comb_seq_sense_ready[stream]
      && seq_comb_sense[stream].is_soft && seq_comb_sense[stream].req.group_size == 15);
  end

endmodule
