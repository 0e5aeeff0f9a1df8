module grl_seq_job_formal
  import grl_pkg::*;
  import grl_seq_pkg::*;
#(
  parameter int unsigned USED_TAGS = 2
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

  input logic             decode_valid,
  input decode_res_t      decode,
  input logic             check_valid,
  input check_res_t       check,
  input logic             outbuf_ready,
  input logic [TAGS-1:0]  tag_busy,
  input logic             wr_done_valid,
  input wr_done_t         wr_done
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // any one of the tags in use, fixed for the run
  logic [TAG_W-1:0] watch_q;

  always_ff @(posedge clk) begin
    watch_q <= watch_q;
  end

  logic        job_ready;
  logic        cpl_valid;
  cpl_req_t    cpl;
  logic        sense_valid;
  sense_req_t  sense;
  logic        outbuf_valid;
  outbuf_cmd_t outbuf;
  logic        disp_abort_valid;
  logic [TAG_W-1:0] disp_abort_tag;
  logic        hif_fault;
  logic        hif_caught;

  grl_seq #(
    .STREAMS(1)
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
    .seq_comb_sense_valid (sense_valid),
    .seq_comb_sense       (sense),
    .comb_seq_sense_ready (sense_ready),
    .comb_seq_done_valid  (done_valid),
    .comb_seq_done        (done),
    .comb_seq_fault       (fault),
    .comb_seq_cutting     (cutting),
    .seq_hif_fault        (hif_fault),
    .seq_hif_caught       (hif_caught),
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

  // jobs in flight, from acceptance to the completion taken
  logic [TAGS-1:0] in_flight_q;
  logic abort_q;
  page_cfg_t [PAGE_TYPES-1:0] page_cfg_q;

  always_ff @(posedge clk) begin
    page_cfg_q <= page_cfg;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      abort_q <= 1'b0;
    end else begin
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (job_take && job.tag == TAG_W'(tag)) begin
          in_flight_q[tag] <= 1'b1;
        end else if (cpl_take && cpl.tag == TAG_W'(tag)) begin
          in_flight_q[tag] <= 1'b0;
        end
      end
      abort_q <= abort_valid;
    end
  end

  // the watched job as its neighbours see it
  seq_entry_t entry;
  logic watch_job;
  logic watch_sense;
  logic watch_done;
  logic watch_cpl;
  logic [BUDGET_W:0] senses_q;
  logic [BUDGET_W-1:0] budget_q;
  logic [OUTSTANDING_W:0] outstanding_q;
  logic check_due_q;
  logic decode_owed_q;
  logic buffer_held_q;
  logic write_held_q;
  logic [1:0] completions_q;
  logic busy_q;

  assign entry = u_seq.entry[watch_q];
  assign watch_job = job_take && job.tag == watch_q;
  assign watch_sense = sense_take && sense.req.tag == watch_q;
  assign watch_done = done_valid && done.tag == watch_q;
  assign watch_cpl = cpl_take && cpl.tag == watch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      senses_q <= '0;
      budget_q <= '0;
      outstanding_q <= '0;
      check_due_q <= 1'b0;
      decode_owed_q <= 1'b0;
      buffer_held_q <= 1'b0;
      write_held_q <= 1'b0;
      completions_q <= '0;
      busy_q <= 1'b0;
    end else begin
      busy_q <= tag_busy[watch_q];
      if (watch_job) begin
        senses_q <= '0;
        budget_q <= job.budget;
        outstanding_q <= '0;
        check_due_q <= 1'b0;
        decode_owed_q <= 1'b0;
        buffer_held_q <= 1'b0;
        write_held_q <= 1'b0;
        completions_q <= '0;
      end else begin
        if (watch_done) begin
          decode_owed_q <= 1'b1;
        end else if (decode_valid && decode.tag == watch_q) begin
          decode_owed_q <= 1'b0;
        end
        senses_q <= senses_q + (BUDGET_W + 1)'(watch_sense);
        outstanding_q <= outstanding_q + (OUTSTANDING_W + 1)'(watch_sense)
            - (OUTSTANDING_W + 1)'(watch_done);
        if (decode_valid && decode.tag == watch_q && entry.phase == PHASE_DECODE
            && !decode.discarded && (decode.converged || entry.is_soft)) begin
          check_due_q <= 1'b1;
        end else if (check_valid && check.tag == watch_q) begin
          check_due_q <= 1'b0;
        end
        if (check_valid && check.tag == watch_q) begin
          buffer_held_q <= 1'b1;
        end else if (outbuf_take && outbuf.tag == watch_q) begin
          buffer_held_q <= 1'b0;
        end
        if (outbuf_take && outbuf.tag == watch_q && outbuf.write) begin
          write_held_q <= 1'b1;
        end else if (wr_done_valid && wr_done.tag == watch_q) begin
          write_held_q <= 1'b0;
        end
        if (watch_cpl && completions_q != 2'd3) begin
          completions_q <= completions_q + 1'b1;
        end
      end
    end
  end

  // The host interface admits a free tag with a legal descriptor and holds its tables. The
  // watched job's results come only for the work it has asked for. The dispatcher shows the
  // job busy from its first sense's data to its decode report, from a converged report to its
  // check, and while it holds the job's output buffer or payload write.
  always_comb begin
    if (rst_n) begin
      watch_in_use : assume (32'(watch_q) < USED_TAGS);
      tags_in_use : assume (!job_valid || (32'(job.tag) < USED_TAGS && !in_flight_q[job.tag]
          && job.budget != '0 && job.retries <= RETRY_W'(RETRY_MAX) && job.stream == '0));
      tables_held : assume (page_cfg == page_cfg_q);
      aborts_apart : assume (!(abort_q && abort_valid) && (!abort_valid || 32'(abort_tag) < USED_TAGS));
      results_in_use : assume ((!done_valid || 32'(done.tag) < USED_TAGS)
          && (!decode_valid || 32'(decode.tag) < USED_TAGS)
          && (!check_valid || 32'(check.tag) < USED_TAGS)
          && (!wr_done_valid || 32'(wr_done.tag) < USED_TAGS));
      done_of_sense : assume (!watch_done || outstanding_q != '0);
      decode_of_read : assume (!(decode_valid && decode.tag == watch_q)
          || (entry.phase == PHASE_DECODE && outstanding_q == '0 && decode_owed_q));
      check_of_decode : assume (!(check_valid && check.tag == watch_q) || check_due_q);
      write_done_of_write : assume (!(wr_done_valid && wr_done.tag == watch_q) || write_held_q);
      busy_while_held : assume (tag_busy[watch_q] || !(decode_owed_q || check_due_q
          || (decode_valid && decode.tag == watch_q) || buffer_held_q || write_held_q));
    end
  end

  always_comb begin
    if (rst_n) begin
      // exactly one completion per admission, only while the job is in flight
      completion_in_flight : assert (!watch_cpl || (in_flight_q[watch_q] && completions_q == '0));
      // nothing held when the completion is offered
      completion_holds_nothing : assert (!(cpl_valid && cpl.tag == watch_q)
          || (outstanding_q == '0 && !decode_owed_q && !check_due_q && !buffer_held_q
          && !write_held_q));
      // the budget bounds the senses
      senses_within_budget : assert (!in_flight_q[watch_q]
          || senses_q <= (BUDGET_W + 1)'(budget_q));
    end
  end

  always_comb begin
    if (rst_n) begin
      completed : cover (watch_cpl && senses_q != '0);
      budget_spent : cover (watch_cpl && senses_q == (BUDGET_W + 1)'(budget_q));
    end
  end

endmodule
