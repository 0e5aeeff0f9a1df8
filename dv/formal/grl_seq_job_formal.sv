module grl_seq_job_formal
  import grl_pkg::*;
  import grl_seq_pkg::*;
#(
    // the enterprise build at two streams, of which the second stays idle
    parameter int unsigned STREAMS = 2,

    // largest budget admitted, in senses
    parameter int unsigned BUDGET_MAX = 31,

    // answers within a bound, or at any time
    parameter bit TIMED = 1'b0,
    // the completion time from the sense gaps proved with TIMED
    parameter bit TOTAL = 1'b0,
    parameter int unsigned SENSE_WAIT = 1,
    parameter int unsigned NAND_WAIT = 2,
    parameter int unsigned DECODE_WAIT = 2,
    parameter int unsigned CHECK_WAIT = 2,
    parameter int unsigned OUTBUF_WAIT = 1,
    parameter int unsigned WRITE_WAIT = 2,
    parameter int unsigned CPL_WAIT = 1,
    parameter int unsigned BUSY_WAIT = 0
) (
    input logic clk,

    input logic                       job_valid,
    input seq_job_t                   job,
    input logic                       abort_valid,
    input logic      [     TAG_W-1:0] abort_tag,
    input logic                       cpl_ready,
    input page_cfg_t [PAGE_TYPES-1:0] page_cfg,

    input logic        sense_ready,
    input logic        fault,
    input logic        cutting,
    input logic        done_valid,
    input sense_done_t done,

    input logic                   decode_valid,
    input decode_res_t            decode,
    input logic                   check_valid,
    input check_res_t             check,
    input logic                   outbuf_ready,
    input logic        [TAGS-1:0] tag_busy,
    input logic                   wr_done_valid,
    input wr_done_t               wr_done
);

  // completion time bound
  // each term is one wait on a job's way, the other tags' groups, buffer commands and completions
  // included, so a job of budget b completes within (b + 1) * SENSE_TIME + FINISH_TIME cycles
  localparam int unsigned GROUP_MAX = (STREAMS > 1) ? SENSES_WIDEST : SENSES_NARROW;
  localparam int unsigned SENSE_SLOT = SENSE_WAIT + 1;
  localparam int unsigned SENSE_TIME = (TAGS - 1) * GROUP_MAX * SENSE_SLOT + 2 * SENSE_SLOT
      + NAND_WAIT + DECODE_WAIT + CHECK_WAIT + (TAGS - 1) * (OUTBUF_WAIT + 1) + 8;
  localparam int unsigned FINISH_TIME = GROUP_MAX * (SENSE_SLOT + NAND_WAIT) + DECODE_WAIT
      + CHECK_WAIT + TAGS * (OUTBUF_WAIT + 1) + WRITE_WAIT + BUSY_WAIT + TAGS * (CPL_WAIT + 1)
      + CPL_WAIT + 14;
  localparam int unsigned BOUND_MAX = (BUDGET_MAX + 1) * SENSE_TIME + FINISH_TIME;
  localparam int unsigned AGE_W = $clog2(BOUND_MAX + 2);
  localparam int unsigned GAP_W = $clog2(SENSE_TIME + FINISH_TIME + 2);
  localparam int unsigned WAIT_W = 4;

  // largest sense gap in each step of a job, as the timed task's induction needs them
  // the figures are those of 3-sense groups, and a longer group adds the answers of its
  // further senses to every step after a soft read, and its requests to a pick that waits
  // behind another job's group
  localparam int unsigned ANSWERS_EXTRA = (GROUP_MAX - SENSES_NARROW) * (NAND_WAIT + 1);
  localparam int unsigned REQUESTS_EXTRA = (GROUP_MAX - SENSES_NARROW) * SENSE_SLOT;
  localparam int unsigned GAP_PICK = 22 + REQUESTS_EXTRA;
  localparam int unsigned GAP_DECODE = 7;
  localparam int unsigned GAP_CHECK = 10;
  localparam int unsigned GAP_DECIDE = 11;
  localparam int unsigned GAP_BUFFER = 13;
  localparam int unsigned GAP_SOFT_DECODE = 20 + ANSWERS_EXTRA;
  localparam int unsigned GAP_SOFT_CHECK = 24 + ANSWERS_EXTRA;
  localparam int unsigned GAP_DRAIN_ANSWER = 36 + ANSWERS_EXTRA;
  localparam int unsigned GAP_DRAIN_DECODE = 42 + ANSWERS_EXTRA;
  localparam int unsigned GAP_DRAIN_CHECK = 46 + ANSWERS_EXTRA;
  localparam int unsigned GAP_DRAIN_BUFFER = 52 + ANSWERS_EXTRA;
  localparam int unsigned GAP_DRAIN_WRITE = 58 + ANSWERS_EXTRA;

  function automatic logic [AGE_W-1:0] time_bound(input logic [BUDGET_W-1:0] budget);
    return (AGE_W'(budget) + 1'b1) * AGE_W'(SENSE_TIME) + AGE_W'(FINISH_TIME);
  endfunction

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  logic                      job_ready;
  logic                      cpl_valid;
  cpl_req_t                  cpl;
  logic                      sense_valid;
  sense_req_t                sense;
  logic                      outbuf_valid;
  outbuf_cmd_t               outbuf;
  logic                      disp_abort_valid;
  logic        [  TAG_W-1:0] disp_abort_tag;
  logic                      hif_fault;
  logic                      hif_caught;

  // every stream but the first is idle
  logic        [STREAMS-1:0] streams_sense_valid;
  sense_req_t  [STREAMS-1:0] streams_sense;
  logic        [STREAMS-1:0] streams_hif_fault;
  logic        [STREAMS-1:0] streams_hif_caught;
  sense_done_t [STREAMS-1:0] streams_done;

  assign sense_valid = streams_sense_valid[0];
  assign sense = streams_sense[0];
  assign hif_fault = streams_hif_fault[0];
  assign hif_caught = streams_hif_caught[0];

  always_comb begin
    streams_done = '0;
    streams_done[0] = done;
  end

  grl_seq #(
      .STREAMS(STREAMS)
  ) u_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .hif_seq_job_valid    (job_valid),
      .hif_seq_job          (job),
      .seq_hif_job_ready    (job_ready),
      .hif_seq_abort_valid  (abort_valid),
      .hif_seq_abort_tag    (abort_tag),
      .seq_hif_cpl_valid    (cpl_valid),
      .seq_hif_cpl          (cpl),
      .hif_seq_cpl_ready    (cpl_ready),
      .hif_seq_page_cfg     (page_cfg),
      .seq_comb_sense_valid (streams_sense_valid),
      .seq_comb_sense       (streams_sense),
      .comb_seq_sense_ready (STREAMS'(sense_ready)),
      .comb_seq_done_valid  (STREAMS'(done_valid)),
      .comb_seq_done        (streams_done),
      .comb_seq_fault       (STREAMS'(fault)),
      .comb_seq_cutting     (STREAMS'(cutting)),
      .seq_hif_fault        (streams_hif_fault),
      .seq_hif_caught       (streams_hif_caught),
      .disp_seq_decode_valid(decode_valid),
      .disp_seq_decode      (decode),
      .disp_seq_check_valid (check_valid),
      .disp_seq_check       (check),
      .seq_disp_outbuf_valid(outbuf_valid),
      .seq_disp_outbuf      (outbuf),
      .disp_seq_outbuf_ready(outbuf_ready),
      .seq_disp_abort_valid (disp_abort_valid),
      .seq_disp_abort_tag   (disp_abort_tag),
      .disp_seq_tag_busy    (tag_busy),
      .hif_wr_done_valid    (wr_done_valid),
      .hif_wr_done          (wr_done)
  );

  logic job_take;
  logic sense_take;
  logic cpl_take;
  logic outbuf_take;

  assign job_take = job_valid && job_ready;
  assign sense_take = sense_valid && sense_ready;
  assign cpl_take = cpl_valid && cpl_ready;
  assign outbuf_take = outbuf_valid && outbuf_ready;

  // port events of each tag
  logic [TAGS-1:0] tag_job;
  logic [TAGS-1:0] tag_sense;
  logic [TAGS-1:0] tag_done;
  logic [TAGS-1:0] tag_failed;
  logic [TAGS-1:0] tag_decode;
  logic [TAGS-1:0] tag_check;
  logic [TAGS-1:0] tag_outbuf;
  logic [TAGS-1:0] tag_wr_done;
  logic [TAGS-1:0] tag_cpl;
  logic [TAGS-1:0] tag_offered;

  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      tag_job[tag] = job_take && job.tag == TAG_W'(tag);
      tag_sense[tag] = sense_take && sense.req.tag == TAG_W'(tag);
      tag_done[tag] = done_valid && done.tag == TAG_W'(tag);
      tag_failed[tag] = tag_done[tag] && done.error;
      tag_decode[tag] = decode_valid && decode.tag == TAG_W'(tag);
      tag_check[tag] = check_valid && check.tag == TAG_W'(tag);
      tag_outbuf[tag] = outbuf_take && outbuf.tag == TAG_W'(tag);
      tag_wr_done[tag] = wr_done_valid && wr_done.tag == TAG_W'(tag);
      tag_cpl[tag] = cpl_take && cpl.tag == TAG_W'(tag);
      tag_offered[tag] = cpl_valid && cpl.tag == TAG_W'(tag);
    end
  end

  // each job as its neighbours see it, from its acceptance
  logic [TAGS-1:0] in_flight_q;
  logic [TAGS-1:0][BUDGET_W:0] senses_q;
  logic [TAGS-1:0][BUDGET_W-1:0] budget_q;
  logic [TAGS-1:0][OUTSTANDING_W:0] outstanding_q;
  logic [TAGS-1:0] decode_owed_q;
  logic [TAGS-1:0] decode_open_q;
  logic [TAGS-1:0] read_failed_q;
  logic [TAGS-1:0] last_taken_q;
  logic [TAGS-1:0] check_due_q;
  logic [TAGS-1:0] buffer_held_q;
  logic [TAGS-1:0] write_held_q;
  logic [TAGS-1:0][AGE_W-1:0] age_q;
  logic [TAGS-1:0][GAP_W-1:0] gap_q;
  logic [TAGS-1:0] held;
  logic [TAGS-1:0] last_out;
  logic [TAGS-1:0] decode_allowed;
  logic [TAGS-1:0] decode_awaited;
  logic [TAGS-1:0] check_open;
  logic abort_q;

  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      held[tag] = decode_owed_q[tag] || check_due_q[tag] || buffer_held_q[tag] || write_held_q[tag];
      last_out[tag] = outstanding_q[tag] == (OUTSTANDING_W + 1)'(1);
      decode_allowed[tag] = decode_open_q[tag] && outstanding_q[tag] == '0
          && u_seq.entry[tag].outstanding == '0
          && (u_seq.entry[tag].phase == PHASE_DECODE || u_seq.entry[tag].phase == PHASE_DRAIN);
      decode_awaited[tag] = decode_allowed[tag] && decode_owed_q[tag];
      check_open[tag] = tag_decode[tag] && u_seq.entry[tag].phase == PHASE_DECODE
          && !decode.discarded && (decode.converged || u_seq.entry[tag].is_soft);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      senses_q <= '0;
      budget_q <= '0;
      outstanding_q <= '0;
      decode_owed_q <= '0;
      decode_open_q <= '0;
      read_failed_q <= '0;
      last_taken_q <= '0;
      check_due_q <= '0;
      buffer_held_q <= '0;
      write_held_q <= '0;
      age_q <= '0;
      gap_q <= '0;
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_valid;
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (tag_job[tag]) begin
          in_flight_q[tag] <= 1'b1;
          senses_q[tag] <= '0;
          budget_q[tag] <= job.budget;
          age_q[tag] <= '0;
          gap_q[tag] <= '0;
        end else begin
          if (tag_cpl[tag]) begin
            in_flight_q[tag] <= 1'b0;
          end
          if (in_flight_q[tag] && age_q[tag] != '1) begin
            age_q[tag] <= age_q[tag] + 1'b1;
          end
          if (tag_sense[tag]) begin
            gap_q[tag] <= '0;
          end else if (in_flight_q[tag] && gap_q[tag] != '1) begin
            gap_q[tag] <= gap_q[tag] + 1'b1;
          end
          senses_q[tag] <= senses_q[tag] + (BUDGET_W + 1)'(tag_sense[tag]);
        end

        // resources, kept across jobs of the tag
        outstanding_q[tag] <= outstanding_q[tag] + (OUTSTANDING_W + 1)'(tag_sense[tag])
            - (OUTSTANDING_W + 1)'(tag_done[tag]);

        // a decode report is owed from the done event of a group's last sense; a read cut short
        // or with a failed sense may end without one
        if (tag_sense[tag] && sense.req.position + 1'b1 == sense.req.group_size) begin
          last_taken_q[tag] <= 1'b1;
        end else if (tag_done[tag] && done.group_last || tag_job[tag]) begin
          last_taken_q[tag] <= 1'b0;
        end
        if (tag_failed[tag]) begin
          decode_owed_q[tag] <= 1'b0;
        end else if (tag_done[tag] && done.group_last && !read_failed_q[tag]) begin
          decode_owed_q[tag] <= 1'b1;
        end else if (tag_decode[tag]) begin
          decode_owed_q[tag] <= 1'b0;
        end
        if (tag_failed[tag]) begin
          read_failed_q[tag] <= 1'b1;
        end else if (tag_decode[tag] || tag_job[tag]) begin
          read_failed_q[tag] <= 1'b0;
        end
        if (tag_done[tag]) begin
          decode_open_q[tag] <= 1'b1;
        end else if (tag_decode[tag] || tag_job[tag]) begin
          decode_open_q[tag] <= 1'b0;
        end
        if (check_open[tag]) begin
          check_due_q[tag] <= 1'b1;
        end else if (tag_check[tag]) begin
          check_due_q[tag] <= 1'b0;
        end
        if (tag_check[tag]) begin
          buffer_held_q[tag] <= 1'b1;
        end else if (tag_outbuf[tag]) begin
          buffer_held_q[tag] <= 1'b0;
        end
        if (tag_outbuf[tag] && outbuf.write) begin
          write_held_q[tag] <= 1'b1;
        end else if (tag_wr_done[tag]) begin
          write_held_q[tag] <= 1'b0;
        end
      end
    end
  end

  // neighbours: legal admissions, and results only for work the job asked for
  always_comb begin
    if (rst_n) begin
      tag_free :
      assume (!job_valid || (!in_flight_q[job.tag] && job.budget != '0
          && 32'(job.budget) <= BUDGET_MAX && job.retries <= RETRY_W'(RETRY_MAX)
          && job.stream == '0));
      aborts_apart : assume (!(abort_q && abort_valid));
    end
  end

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_results
    always_comb begin
      if (rst_n) begin
        done_of_sense : assume (!tag_done[tag] || outstanding_q[tag] != '0);
        last_of_group :
        assume (!tag_done[tag] || done.group_last == (last_taken_q[tag] && last_out[tag]));
        decode_of_read : assume (!tag_decode[tag] || decode_allowed[tag]);
        check_of_decode : assume (!tag_check[tag] || check_due_q[tag]);
        write_done_of_write : assume (!tag_wr_done[tag] || write_held_q[tag]);
        busy_while_held : assume (tag_busy[tag] || !held[tag]);
      end
    end

    // the records follow one output buffer per tag, so this is proved where buffer commands are
    // taken in time and assumed elsewhere, where a command may wait as long as the retry's read
    if (TIMED) begin : g_checked
      always_comb begin
        if (rst_n) begin
          check_of_free_buffer : assert (!tag_check[tag] || !buffer_held_q[tag]);
        end
      end
    end else begin : g_assumed
      always_comb begin
        if (rst_n) begin
          check_of_free_buffer : assume (!tag_check[tag] || !buffer_held_q[tag]);
        end
      end
    end
  end

  // bounded answers
  // the nand wait restarts at each answer of the tag and at a sense that finds none outstanding
  logic [WAIT_W-1:0] sense_wait_q;
  logic [WAIT_W-1:0] outbuf_wait_q;
  logic [WAIT_W-1:0] cpl_wait_q;
  logic [TAGS-1:0][WAIT_W-1:0] nand_wait_q;
  logic [TAGS-1:0][WAIT_W-1:0] decode_wait_q;
  logic [TAGS-1:0][WAIT_W-1:0] check_wait_q;
  logic [TAGS-1:0][WAIT_W-1:0] write_wait_q;
  logic [TAGS-1:0][WAIT_W-1:0] busy_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_wait_q <= '0;
      outbuf_wait_q <= '0;
      cpl_wait_q <= '0;
      nand_wait_q <= '0;
      decode_wait_q <= '0;
      check_wait_q <= '0;
      write_wait_q <= '0;
      busy_wait_q <= '0;
    end else begin
      sense_wait_q <= (sense_valid && !sense_ready) ? sense_wait_q + 1'b1 : '0;
      outbuf_wait_q <= (outbuf_valid && !outbuf_ready) ? outbuf_wait_q + 1'b1 : '0;
      cpl_wait_q <= (cpl_valid && !cpl_ready) ? cpl_wait_q + 1'b1 : '0;
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        nand_wait_q[tag] <= (outstanding_q[tag] != '0 && !tag_done[tag])
            ? nand_wait_q[tag] + 1'b1 : '0;
        decode_wait_q[tag] <= (decode_awaited[tag] && !tag_decode[tag])
            ? decode_wait_q[tag] + 1'b1 : '0;
        check_wait_q[tag] <= (check_due_q[tag] && !tag_check[tag]) ? check_wait_q[tag] + 1'b1 : '0;
        write_wait_q[tag] <= (write_held_q[tag] && !tag_wr_done[tag])
            ? write_wait_q[tag] + 1'b1 : '0;
        busy_wait_q[tag] <= (tag_busy[tag] && !held[tag]) ? busy_wait_q[tag] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    if (rst_n && TIMED) begin
      sense_in_time : assume (!(sense_valid && sense_wait_q == WAIT_W'(SENSE_WAIT)) || sense_ready);
      outbuf_in_time :
      assume (!(outbuf_valid && outbuf_wait_q == WAIT_W'(OUTBUF_WAIT)) || outbuf_ready);
      cpl_in_time : assume (!(cpl_valid && cpl_wait_q == WAIT_W'(CPL_WAIT)) || cpl_ready);
    end
  end

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_answers
    always_comb begin
      if (rst_n && TIMED) begin
        nand_in_time :
        assume (!(outstanding_q[tag] != '0
            && nand_wait_q[tag] == WAIT_W'(NAND_WAIT)) || tag_done[tag]);
        decode_in_time :
        assume (!(decode_awaited[tag]
            && decode_wait_q[tag] == WAIT_W'(DECODE_WAIT)) || tag_decode[tag]);
        check_in_time :
        assume (!(check_due_q[tag] && check_wait_q[tag] == WAIT_W'(CHECK_WAIT)) || tag_check[tag]);
        write_in_time :
        assume (!(write_held_q[tag] && write_wait_q[tag] == WAIT_W'(WRITE_WAIT))
            || tag_wr_done[tag]);
        busy_in_time :
        assume (!(tag_busy[tag] && !held[tag] && busy_wait_q[tag] == WAIT_W'(BUSY_WAIT)));
      end
    end
  end

  // the sequencer's stages as each tag sees them
  logic [TAGS-1:0] busy_last_q;
  logic [TAGS-1:0] held_last_q;
  logic [TAGS-1:0] job_staged;
  logic [TAGS-1:0] pick_staged;
  logic [TAGS-1:0] sense_staged;
  logic [TAGS-1:0] done_staged;
  logic [TAGS-1:0] decode_staged;
  logic [TAGS-1:0] check_staged;
  logic [TAGS-1:0] write_staged;
  logic [TAGS-1:0] cpl_staged;
  logic [TAGS-1:0] command_staged;
  logic [TAGS-1:0][OUTSTANDING_W:0] in_pipe;
  logic [TAGS-1:0][31:0] in_table;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_last_q <= '1;
      held_last_q <= '0;
    end else begin
      busy_last_q <= tag_busy;
      held_last_q <= held;
    end
  end

  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      job_staged[tag] = u_seq.job_valid_s1 && u_seq.job_s1.tag == TAG_W'(tag);
      pick_staged[tag] = u_seq.g_sense[0].u_sense.pick_valid_s1
          && u_seq.g_sense[0].u_sense.pick_tag_s1 == TAG_W'(tag);
      sense_staged[tag] = sense_valid && sense.req.tag == TAG_W'(tag);
      done_staged[tag] = u_seq.done_valid_s1[0] && u_seq.done_s1[0].tag == TAG_W'(tag);
      decode_staged[tag] = u_seq.decode_valid_s1 && u_seq.decode_s1.tag == TAG_W'(tag);
      check_staged[tag] = u_seq.check_valid_s1 && u_seq.check_s1.tag == TAG_W'(tag);
      write_staged[tag] = u_seq.wr_done_valid_s1 && u_seq.wr_done_s1.tag == TAG_W'(tag);
      cpl_staged[tag] = u_seq.u_cpl.pick_valid_s1 && u_seq.u_cpl.pick_tag_s1 == TAG_W'(tag);
      command_staged[tag] = outbuf_valid && outbuf.tag == TAG_W'(tag);
      in_pipe[tag] = (OUTSTANDING_W + 1)'(pick_staged[tag])
          + (OUTSTANDING_W + 1)'(sense_staged[tag]);
      in_table[tag] = 32'(outstanding_q[tag]) + 32'(in_pipe[tag]) + 32'(done_staged[tag]);
    end
  end

  // invariants that make the job properties inductive
  for (genvar stream = 1; stream < STREAMS; stream++) begin : g_invariants_idle
    always_comb begin
      if (rst_n) begin
        idle_pick : assert (!u_seq.g_sense[stream].u_sense.pick_valid_s1);
        idle_request : assert (!u_seq.g_sense[stream].u_sense.sense_valid_s2);
        idle_answers : assert (!u_seq.done_valid_s1[stream] && !u_seq.fault_s1[stream]);
      end
    end
  end

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_invariants
    seq_entry_t entry;
    logic quiet;

    assign entry = u_seq.entry[tag];
    assign quiet = !pick_staged[tag] && !sense_staged[tag] && !done_staged[tag]
        && outstanding_q[tag] == '0 && entry.outstanding == '0;

    always_comb begin
      if (rst_n) begin
        busy_copy : assert (u_seq.tag_busy_s1[tag] == busy_last_q[tag]);
        busy_of_held : assert (busy_last_q[tag] || !held_last_q[tag]);
        phase_legal : assert (entry.phase <= PHASE_CPL && entry.stream == '0);
        idle_free :
        assert (in_flight_q[tag] || (entry.phase == PHASE_FREE && !job_staged[tag] && quiet
            && !held[tag] && !cpl_staged[tag] && !tag_offered[tag] && !command_staged[tag]
            && !entry.outbuf_pending && !entry.write_pending));
        admit_staged :
        assert (!job_staged[tag] || (entry.phase == PHASE_FREE && quiet && senses_q[tag] == '0
            && u_seq.job_s1.budget == budget_q[tag] && !held[tag] && !cpl_staged[tag]
            && !tag_offered[tag] && !command_staged[tag]
            && !entry.outbuf_pending && !entry.write_pending));
        admitted :
        assert (!in_flight_q[tag] || job_staged[tag] || (entry.phase != PHASE_FREE
            && entry.used == senses_q[tag][BUDGET_W-1:0] && !senses_q[tag][BUDGET_W]
            && entry.budget == budget_q[tag]));
        picks_counted :
        assert (job_staged[tag] || !in_flight_q[tag] || 32'(entry.outstanding) == in_table[tag]);
        picks_in_group : assert (in_pipe[tag] <= (OUTSTANDING_W + 1)'(entry.picked));
        group_legal :
        assert (entry.phase == PHASE_FREE || (entry.is_soft
            ? (entry.group_size == GROUP_NARROW
               || (STREAMS > 1) && entry.group_size inside {GROUP_WIDE, GROUP_WIDEST})
            : entry.group_size == GROUP_HARD));
        sensing : assert (entry.phase != PHASE_SENSE || entry.picked < entry.group_size);
        no_picks :
        assert (!(entry.phase inside {PHASE_FREE, PHASE_CHECK, PHASE_DECIDE, PHASE_CPL}) || quiet);
        group_within_budget :
        assert (entry.phase != PHASE_SENSE || job_staged[tag]
            || 32'(entry.used) + 32'(in_pipe[tag]) + 32'(entry.group_size) - 32'(entry.picked)
            <= 32'(entry.budget));
        picks_within_budget :
        assert (!in_flight_q[tag] || job_staged[tag]
            || 32'(entry.used) + 32'(in_pipe[tag]) <= 32'(entry.budget));
        decode_owed :
        assert (!(entry.phase == PHASE_DECODE && entry.outstanding == '0 && !decode_staged[tag]
            && entry.picked == entry.group_size) || decode_owed_q[tag]);
        decode_cancelled :
        assert (!(entry.phase == PHASE_DECODE && entry.picked != entry.group_size)
            || (entry.picked == '0 && u_seq.abort_valid_s1 && u_seq.abort_tag_s1 == TAG_W'(tag)));
        buffer_pending :
        assert (buffer_held_q[tag] == (entry.outbuf_pending || command_staged[tag]
            || check_staged[tag] && entry.phase inside {PHASE_CHECK, PHASE_DRAIN}));
        one_buffer :
        assert (2'(entry.outbuf_pending) + 2'(command_staged[tag]) + 2'(check_staged[tag]) <= 2'd1);
        buffer_before_senses :
        assert (!entry.outbuf_pending || entry.phase inside {PHASE_DECIDE, PHASE_DRAIN}
            || entry.phase == PHASE_SENSE && entry.picked == '0 && quiet);
        write_pending :
        assert (entry.write_pending == (write_held_q[tag] || write_staged[tag]
            || command_staged[tag] && outbuf.write) && !(write_held_q[tag] && write_staged[tag])
            && (!command_staged[tag] || !(write_held_q[tag] || write_staged[tag])));
        held_news :
        assert (!held[tag] || held_last_q[tag] || done_staged[tag] || check_staged[tag]
            || entry.write_pending);
        picks_answered :
        assert (entry.outstanding <= entry.picked && entry.picked <= entry.group_size);
        check_staged_phase :
        assert (!check_staged[tag] || entry.phase inside {PHASE_CHECK, PHASE_DRAIN});
        check_due_phase :
        assert (!check_due_q[tag] || entry.phase inside {PHASE_CHECK, PHASE_DRAIN}
            || decode_staged[tag] && entry.phase == PHASE_DECODE);
        stopped :
        assert (!(entry.aborted || entry.nand_error)
            || entry.phase inside {PHASE_FREE, PHASE_DRAIN, PHASE_CPL}
            || entry.phase inside {PHASE_SENSE, PHASE_DECODE} && entry.outstanding != '0);
        group_holds_stream :
        assert (!(entry.phase == PHASE_SENSE && entry.picked != '0) || pick_staged[tag]);
        checking : assert (entry.phase != PHASE_CHECK || entry.picked == entry.group_size);
        check_awaited :
        assert (entry.phase != PHASE_CHECK || check_due_q[tag] || check_staged[tag]);
        one_wait : assert (!(decode_owed_q[tag] && check_due_q[tag]));
        decode_owed_phase :
        assert (!decode_owed_q[tag] || entry.phase inside {PHASE_DECODE, PHASE_DRAIN});
        last_taken :
        assert (!last_taken_q[tag] || (outstanding_q[tag] != '0 && in_pipe[tag] == '0
            && entry.phase inside {PHASE_DECODE, PHASE_DRAIN}));
        last_awaited :
        assert (!(entry.phase == PHASE_DECODE && outstanding_q[tag] != '0 && in_pipe[tag] == '0)
            || last_taken_q[tag]);
        failed_read :
        assert (!read_failed_q[tag] || entry.nand_error
            || done_staged[tag] && u_seq.done_s1[0].error);
        pick_phase :
        assert (!(pick_staged[tag] || sense_staged[tag])
            || entry.phase inside {PHASE_SENSE, PHASE_DECODE, PHASE_DRAIN});
        request_position :
        assert (!sense_staged[tag] || (sense.req.group_size == entry.group_size
            && sense.req.position
            == entry.picked - SENSE_POS_W'(1) - SENSE_POS_W'(pick_staged[tag])));
        group_issued :
        assert (entry.phase == PHASE_FREE
            || 32'(entry.used) + 32'(in_pipe[tag]) >= 32'(entry.picked));
        check_alone : assert (!check_due_q[tag] || quiet && !decode_open_q[tag]);
        decode_open : assert (!decode_owed_q[tag] || decode_open_q[tag]);
        decode_closed :
        assert (!decode_open_q[tag] || !(entry.phase inside {PHASE_CHECK, PHASE_DECIDE})
            && !(entry.phase inside {PHASE_SENSE, PHASE_DECODE} && 32'(entry.picked)
            <= 32'(in_pipe[tag]) + 32'(outstanding_q[tag])));
        decode_alone :
        assert (!decode_owed_q[tag] || (outstanding_q[tag] == '0 && in_pipe[tag] == '0));
        write_last :
        assert (!(entry.write_pending || entry.outbuf_pending && entry.outbuf_write)
            || (entry.phase == PHASE_DRAIN && quiet && !decode_owed_q[tag] && !check_due_q[tag]
            && !check_staged[tag] && !decode_staged[tag] && !decode_open_q[tag]
            && !(entry.write_pending && entry.outbuf_pending)
            && (!entry.write_pending || buffer_held_q[tag] == command_staged[tag])));
        one_completion : assert (entry.phase != PHASE_CPL || cpl_staged[tag] != tag_offered[tag]);
        completing :
        assert (!(entry.phase == PHASE_CPL || cpl_staged[tag] || tag_offered[tag])
            || (entry.phase == PHASE_CPL && quiet && !held[tag] && !entry.outbuf_pending
            && !entry.write_pending && !command_staged[tag]));
      end
    end
  end

  // every wait within its limit
  always_comb begin
    if (rst_n && TIMED) begin
      sense_wait_kept : assert (sense_wait_q <= WAIT_W'(SENSE_WAIT));
      outbuf_wait_kept : assert (outbuf_wait_q <= WAIT_W'(OUTBUF_WAIT));
      cpl_wait_kept : assert (cpl_wait_q <= WAIT_W'(CPL_WAIT));
    end
  end

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_waits
    always_comb begin
      if (rst_n && TIMED) begin
        nand_wait_kept : assert (nand_wait_q[tag] <= WAIT_W'(NAND_WAIT));
        decode_wait_kept : assert (decode_wait_q[tag] <= WAIT_W'(DECODE_WAIT));
        check_wait_kept : assert (check_wait_q[tag] <= WAIT_W'(CHECK_WAIT));
        write_wait_kept : assert (write_wait_q[tag] <= WAIT_W'(WRITE_WAIT));
        busy_wait_kept : assert (busy_wait_q[tag] <= WAIT_W'(BUSY_WAIT));
      end
    end
  end

  // sense gaps at each step of a read
  for (genvar tag = 0; tag < TAGS; tag++) begin : g_gaps
    seq_entry_t entry;
    logic [GAP_W-1:0] gap;
    logic reading;
    logic draining;

    assign entry = u_seq.entry[tag];
    assign gap = gap_q[tag];
    assign reading = in_flight_q[tag] && !job_staged[tag]
        && entry.phase inside {PHASE_SENSE, PHASE_DECODE, PHASE_CHECK, PHASE_DECIDE};
    assign draining = in_flight_q[tag] && !job_staged[tag] && entry.phase == PHASE_DRAIN;

    // senses of other jobs that go first, their groups under way and their picks
    int unsigned others_ahead;

    always_comb begin
      others_ahead = 0;
      for (int unsigned other = 0; other < TAGS; other++) begin
        if (other != tag) begin
          others_ahead += 32'(in_pipe[other]);
          if (u_seq.entry[other].phase == PHASE_SENSE && u_seq.entry[other].picked != '0) begin
            others_ahead += 32'(u_seq.entry[other].group_size - u_seq.entry[other].picked);
          end
        end
      end
    end

    always_comb begin
      if (rst_n && TIMED) begin
        gap_of_admit : assert (!job_staged[tag] || gap == '0);
        gap_of_pick :
        assert (!(reading && entry.phase == PHASE_SENSE && entry.picked == '0)
            || 32'(gap) + SENSE_SLOT * others_ahead <= GAP_PICK);
        gap_of_request : assert (!(reading && in_pipe[tag] != '0) || gap <= GAP_W'(SENSE_TIME - 1));
        gap_of_answer :
        assert (!(reading && in_pipe[tag] == '0 && outstanding_q[tag] != '0)
            || 32'(gap) + 32'(NAND_WAIT) - 32'(nand_wait_q[tag])
            + (NAND_WAIT + 1) * (32'(outstanding_q[tag]) - 1)
            < (NAND_WAIT + 1) * 32'(entry.group_size));
        gap_of_drain_outstanding :
        assert (!(draining && in_pipe[tag] == '0 && outstanding_q[tag] != '0)
            || 32'(gap) + 32'(NAND_WAIT) - 32'(nand_wait_q[tag])
            + (NAND_WAIT + 1) * (32'(outstanding_q[tag]) - 1)
            < (NAND_WAIT + 1) * 32'(entry.group_size));
        gap_of_answered :
        assert (!(reading && in_pipe[tag] == '0 && outstanding_q[tag] == '0 && done_staged[tag])
            || 32'(gap) <= (NAND_WAIT + 1) * 32'(entry.group_size));
        gap_of_decode :
        assert (!(reading && !entry.is_soft && entry.phase == PHASE_DECODE && in_pipe[tag] == '0
            && outstanding_q[tag] == '0 && !done_staged[tag] && entry.picked != '0)
            || gap <= GAP_W'(GAP_DECODE));
        gap_of_check :
        assert (!(reading && !entry.is_soft && entry.phase == PHASE_CHECK)
            || gap <= GAP_W'(GAP_CHECK));
        gap_of_buffer :
        assert (!(reading && entry.phase == PHASE_SENSE && entry.outbuf_pending)
            || gap <= GAP_W'(GAP_BUFFER));
        command_taken :
        assert (!(command_staged[tag] && !(entry.phase inside {PHASE_DECIDE, PHASE_DRAIN}))
            || entry.phase inside {PHASE_SENSE, PHASE_DECODE} && outstanding_q[tag] == '0
            && !sense_staged[tag] && !done_staged[tag]
            && 32'(entry.picked) <= 32'(outbuf_wait_q));
        gap_of_decide :
        assert (!(reading && entry.phase == PHASE_DECIDE) || gap <= GAP_W'(GAP_DECIDE));
        gap_of_soft_decode :
        assert (!(reading && entry.is_soft && entry.phase == PHASE_DECODE)
            || gap <= GAP_W'(GAP_SOFT_DECODE));
        gap_of_drain_answer :
        assert (!(draining && (in_pipe[tag] != '0 || outstanding_q[tag] != '0
            || done_staged[tag])) || gap <= GAP_W'(GAP_DRAIN_ANSWER));
        gap_of_drain_decode :
        assert (!(draining && (decode_owed_q[tag] || decode_staged[tag]))
            || gap <= GAP_W'(GAP_DRAIN_DECODE));
        gap_of_drain_check :
        assert (!(draining && (check_due_q[tag] || check_staged[tag]))
            || gap <= GAP_W'(GAP_DRAIN_CHECK));
        gap_of_drain_buffer :
        assert (!(draining && (entry.outbuf_pending || command_staged[tag]))
            || gap <= GAP_W'(GAP_DRAIN_BUFFER));
        gap_of_drain_write :
        assert (!(draining && entry.write_pending) || gap <= GAP_W'(GAP_DRAIN_WRITE));
        gap_of_soft_check :
        assert (!(reading && entry.is_soft && entry.phase == PHASE_CHECK)
            || gap <= GAP_W'(GAP_SOFT_CHECK));
      end
    end
  end

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_jobs
    always_comb begin
      if (rst_n && !TIMED && !TOTAL) begin
        // senses taken never exceed the budget
        senses_within_budget :
        assert (!in_flight_q[tag] || senses_q[tag] <= (BUDGET_W + 1)'(budget_q[tag]));

        // nothing held when the completion is offered
        completion_holds_nothing :
        assert (!tag_offered[tag] || (outstanding_q[tag] == '0 && !held[tag]));
      end

      // each sense within SENSE_TIME of the acceptance or the sense before, the completion
      // within SENSE_TIME + FINISH_TIME of the last
      if (rst_n && TIMED) begin
        sense_in_time : assert (!tag_sense[tag] || gap_q[tag] < GAP_W'(SENSE_TIME));
        finish_in_time :
        assert (!in_flight_q[tag] || gap_q[tag] < GAP_W'(SENSE_TIME + FINISH_TIME));
      end

      // the sum over the senses of the budget, the proved results above taken as given
      if (rst_n && TOTAL) begin
        sense_gap : assume (!tag_sense[tag] || gap_q[tag] < GAP_W'(SENSE_TIME));
        finish_gap : assume (!in_flight_q[tag] || gap_q[tag] < GAP_W'(SENSE_TIME + FINISH_TIME));
        budget_kept : assume (!in_flight_q[tag] || senses_q[tag] <= (BUDGET_W + 1)'(budget_q[tag]));
        gap_within_age : assert (!in_flight_q[tag] || AGE_W'(gap_q[tag]) <= age_q[tag]);
        age_of_senses :
        assert (!in_flight_q[tag] || age_q[tag] - AGE_W'(gap_q[tag])
            <= AGE_W'(senses_q[tag]) * AGE_W'(SENSE_TIME));
        completion_in_time : assert (!in_flight_q[tag] || age_q[tag] < time_bound(budget_q[tag]));
      end
    end
  end

  always_comb begin
    if (rst_n && !TIMED && !TOTAL) begin
      // one completion per acceptance, offered only while the job is in flight
      completion_in_flight : assert (!cpl_valid || in_flight_q[cpl.tag]);
    end
  end

  always_comb begin
    if (rst_n) begin
      completed : cover (cpl_take && senses_q[cpl.tag] != '0);
      budget_spent :
      cover (cpl_take && senses_q[cpl.tag] == (BUDGET_W + 1)'(budget_q[cpl.tag])
          && budget_q[cpl.tag] > BUDGET_W'(1));
      both_busy : cover (in_flight_q == '1 && outstanding_q[0] != '0 && outstanding_q[1] != '0);
      first_retry : cover (sense_take && u_seq.entry[sense.req.tag].step == STEP_DEFAULT + 1'b1);
    end
  end

  if (STREAMS > 1) begin : g_widest_covers
    always_comb begin
      if (rst_n) begin
        widest_whole :
        cover (sense_take && sense.req.group_size == GROUP_WIDEST
            && sense.req.position == GROUP_WIDEST - 1'b1);
        widest_after_hard :
        cover (sense_take && sense.req.group_size == GROUP_WIDEST && sense.req.position == '0
            && u_seq.entry[sense.req.tag].last_step != STEP_NONE);
      end
    end
  end

endmodule
