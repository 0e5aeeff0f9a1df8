module grl_hif_job_formal
  import grl_pkg::*;
  import grl_hif_pkg::*;
#(
    parameter int unsigned USED_TAGS   = 2,
    parameter int unsigned QUEUE_DEPTH = 2,
    parameter int unsigned TRACK_DEPTH = 2
) (
    input logic clk,

    input logic                       desc_valid,
    input hif_desc_t                  desc,
    input logic      [RING_IDX_W-1:0] sq_mask,
    input logic                       sq_clear,
    input logic                       ct_hif_active_bank,
    input code_rec_t                  ct_hif_rec,
    input logic                       seq_hif_job_ready,
    input logic                       enc_admit_room,

    input logic                  fatal,
    input logic [    BASE_W-1:0] cq_base,
    input logic [RING_IDX_W-1:0] cq_mask,
    input logic [RING_IDX_W-1:0] cq_head,
    input logic                  cq_clear,

    input logic                 seq_cpl_valid,
    input cpl_req_t             seq_cpl,
    input logic                 enc_cpl_valid,
    input cpl_req_t             enc_cpl,
    input logic                 abort_valid,
    input logic     [TAG_W-1:0] abort_tag,
    input logic                 enc_abort_taken,

    input logic       aw_ready,
    input logic       w_ready,
    input logic       b_valid,
    input logic [1:0] b_resp
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // any one tag, fixed for the run; firmware uses the first USED_TAGS tags
  logic [TAG_W-1:0] watch_q;

  always_ff @(posedge clk) begin
    watch_q <= watch_q;
  end

  logic                        desc_ready;
  logic       [RING_IDX_W-1:0] sq_head;
  code_ref_t                   hif_ct_rec_ref;
  logic                        job_start_valid;
  logic                        job_start_bank;
  logic       [      TAGS-1:0] tag_busy;
  logic                        admit;
  logic                        admit_pass;
  logic       [     TAG_W-1:0] admit_tag;
  tag_info_t                   admit_info;
  logic       [    BASE_W-1:0] admit_buf_base;
  logic                        job_valid;
  seq_job_t                    job;
  logic                        enc_admit_valid;
  enc_entry_t                  enc_admit_job;
  logic                        fail_room;
  logic                        fail_valid;
  cpl_item_t                   fail_item;
  logic       [    JOBS_W-1:0] jobs;
  logic                        abort_ignored;
  logic                        seq_abort_valid;
  logic       [     TAG_W-1:0] seq_abort_tag;
  logic                        info_read;
  logic       [     TAG_W-1:0] info_read_tag;
  tag_info_t                   info_read_data;
  logic       [    BASE_W-1:0] buf_read_data;

  logic                        job_cpl_valid;
  cpl_req_t                    job_cpl;
  logic                        job_cpl_ready;
  logic                        job_cpl_accept;
  logic                        grant_enc;
  logic                        seq_cpl_accept;
  logic       [RING_IDX_W-1:0] cq_tail;
  logic                        cq_phase;
  logic                        aw_valid;
  logic       [AXI_ADDR_W-1:0] aw_addr;
  logic                        w_valid;
  logic       [AXI_DATA_W-1:0] w_data;
  logic                        cpl_int_set;
  logic                        cpl_error_set;
  logic                        release_valid;
  logic       [     TAG_W-1:0] release_tag;
  logic                        job_end_valid;
  logic                        job_end_bank;
  logic                        cpl_busy;

  grl_hif_admit #(
      .STREAMS(1)
  ) u_admit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .desc_valid            (desc_valid),
      .desc                  (desc),
      .desc_ready            (desc_ready),
      .sq_mask               (sq_mask),
      .sq_clear              (sq_clear),
      .sq_head               (sq_head),
      .ct_hif_active_bank    (ct_hif_active_bank),
      .hif_ct_rec_ref        (hif_ct_rec_ref),
      .ct_hif_rec            (ct_hif_rec),
      .hif_ct_job_start_valid(job_start_valid),
      .hif_ct_job_start_bank (job_start_bank),
      .tag_busy              (tag_busy),
      .admit                 (admit),
      .admit_pass            (admit_pass),
      .admit_tag             (admit_tag),
      .admit_info            (admit_info),
      .admit_buf_base        (admit_buf_base),
      .hif_seq_job_valid     (job_valid),
      .hif_seq_job           (job),
      .seq_hif_job_ready     (seq_hif_job_ready),
      .enc_admit_valid       (enc_admit_valid),
      .enc_admit_job         (enc_admit_job),
      .enc_admit_room        (enc_admit_room),
      .fail_room             (fail_room),
      .seq_hif_cpl_valid     (job_cpl_valid),
      .fail_valid            (fail_valid),
      .fail_item             (fail_item)
  );

  grl_hif_tags u_tags (
      .clk                (clk),
      .rst_n              (rst_n),
      .admit_valid        (admit_pass),
      .admit_tag          (admit_tag),
      .admit_info         (admit_info),
      .admit_buf_base     (admit_buf_base),
      .tag_busy           (tag_busy),
      .jobs               (jobs),
      .job_offer          (job_valid),
      .job_accept         (job_valid && seq_hif_job_ready),
      .job_accept_tag     (job.tag),
      .cpl_accept         (seq_cpl_accept),
      .cpl_accept_tag     (seq_cpl.tag),
      .cpl_offer          (seq_cpl_valid),
      .release_valid      (release_valid),
      .release_tag        (release_tag),
      .abort_valid        (abort_valid),
      .abort_tag          (abort_tag),
      .enc_abort_taken    (enc_abort_taken),
      .abort_ignored      (abort_ignored),
      .hif_seq_abort_valid(seq_abort_valid),
      .hif_seq_abort_tag  (seq_abort_tag),
      .info_read          (info_read),
      .info_read_tag      (info_read_tag),
      .info_read_data     (info_read_data),
      .buf_read           (1'b0),
      .buf_read_tag       ('0),
      .buf_read_data      (buf_read_data)
  );

  grl_hif_cpl #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .TRACK_DEPTH(TRACK_DEPTH)
  ) u_cpl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fatal               (fatal),
      .cq_base             (cq_base),
      .cq_mask             (cq_mask),
      .cq_head             (cq_head),
      .cq_clear            (cq_clear),
      .cq_tail             (cq_tail),
      .cq_phase            (cq_phase),
      .seq_hif_cpl_valid   (job_cpl_valid),
      .seq_hif_cpl         (job_cpl),
      .hif_seq_cpl_ready   (job_cpl_ready),
      .cpl_accept          (job_cpl_accept),
      .fail_room           (fail_room),
      .fail_valid          (fail_valid),
      .fail_item           (fail_item),
      .info_read           (info_read),
      .info_read_tag       (info_read_tag),
      .info_read_data      (info_read_data),
      .aw_valid            (aw_valid),
      .aw_addr             (aw_addr),
      .aw_ready            (aw_ready),
      .w_valid             (w_valid),
      .w_data              (w_data),
      .w_ready             (w_ready),
      .b_valid             (b_valid),
      .b_resp              (b_resp),
      .cpl_int_set         (cpl_int_set),
      .cpl_error_set       (cpl_error_set),
      .release_valid       (release_valid),
      .release_tag         (release_tag),
      .hif_ct_job_end_valid(job_end_valid),
      .hif_ct_job_end_bank (job_end_bank),
      .busy                (cpl_busy)
  );

  // sequencer and encode completions share the queue, any order between the two will do
  assign grant_enc = enc_cpl_valid && !seq_cpl_valid;
  assign job_cpl_valid = seq_cpl_valid || enc_cpl_valid;
  assign job_cpl = grant_enc ? enc_cpl : seq_cpl;
  assign seq_cpl_accept = seq_cpl_valid && job_cpl_ready;

  // encode jobs, from admission to their completion
  logic [TAGS-1:0] enc_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_held_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (enc_admit_valid && enc_admit_job.tag == TAG_W'(tag)) begin
          enc_held_q[tag] <= 1'b1;
        end else if (job_cpl_accept && grant_enc && enc_cpl.tag == TAG_W'(tag)) begin
          enc_held_q[tag] <= 1'b0;
        end
      end
    end
  end

  // entry writes waiting for their response
  logic [3:0] writes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '0;
    end else begin
      writes_q <= writes_q + 4'(aw_valid && aw_ready) - 4'(b_valid);
    end
  end

  // completion offers and aborts
  // the sequencer takes at least three cycles from a job's acceptance to its completion offer,
  // and the abort held for a job still being offered relies on that margin
  logic                      seq_offer_q;
  cpl_req_t                  seq_offer_cpl_q;
  logic                      enc_offer_q;
  cpl_req_t                  enc_offer_cpl_q;
  logic                      abort_q;
  logic     [1:0]            accepted_q;
  logic     [1:0][TAG_W-1:0] accepted_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_offer_q <= 1'b0;
      seq_offer_cpl_q <= '0;
      enc_offer_q <= 1'b0;
      enc_offer_cpl_q <= '0;
      abort_q <= 1'b0;
      accepted_q <= 1'b0;
      accepted_tag_q <= '0;
    end else begin
      seq_offer_q <= seq_cpl_valid && !seq_cpl_accept;
      seq_offer_cpl_q <= seq_cpl;
      enc_offer_q <= enc_cpl_valid && !(job_cpl_accept && grant_enc);
      enc_offer_cpl_q <= enc_cpl;
      abort_q <= abort_valid;
      accepted_q <= {accepted_q[0], job_valid && seq_hif_job_ready};
      accepted_tag_q <= {accepted_tag_q[0], job.tag};
    end
  end

  always_comb begin
    if (rst_n) begin
      tags_in_use : assume (32'(desc.tag) < USED_TAGS);
      seq_owns_tag : assume (!seq_cpl_valid || u_tags.active_q[seq_cpl.tag]);
      enc_owns_tag : assume (!enc_cpl_valid || enc_held_q[enc_cpl.tag]);
      seq_offer_kept : assume (!seq_offer_q || (seq_cpl_valid && seq_cpl == seq_offer_cpl_q));
      enc_offer_kept : assume (!enc_offer_q || (enc_cpl_valid && enc_cpl == enc_offer_cpl_q));
      no_early_completion :
      assume (!(seq_cpl_valid && ((accepted_q[0]
          && seq_cpl.tag == accepted_tag_q[0]) || (accepted_q[1]
          && seq_cpl.tag == accepted_tag_q[1]))));
      response_for_write : assume (!b_valid || writes_q != '0);
      aborts_apart : assume (!(abort_q && abort_valid));
      enc_abort_owned :
      assume (!enc_abort_taken || (abort_valid && enc_held_q[abort_tag]
          && !(enc_cpl_valid && enc_cpl.tag == abort_tag)));
    end
  end

  // entries written for the watched tag since its admission
  logic commit_watch;
  logic [1:0] entries_q;
  logic offered_q;
  logic offered_now;
  logic late_abort;
  logic late_abort_q;

  assign offered_now = offered_q || (seq_cpl_valid && seq_cpl.tag == watch_q)
      || (enc_cpl_valid && enc_cpl.tag == watch_q);
  assign late_abort = abort_valid && abort_tag == watch_q && (!tag_busy[watch_q] || offered_now);

  assign commit_watch = u_cpl.commit && u_cpl.track_head.from_seq
      && u_cpl.track_head.tag == watch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_q <= '0;
      offered_q <= 1'b0;
      late_abort_q <= 1'b0;
    end else begin
      if (admit_pass && admit_tag == watch_q) begin
        entries_q <= '0;
      end else if (commit_watch && entries_q != 2'd3) begin
        entries_q <= entries_q + 1'b1;
      end
      if (admit_pass && admit_tag == watch_q) begin
        offered_q <= 1'b0;
      end else if ((seq_cpl_valid && seq_cpl.tag == watch_q)
          || (enc_cpl_valid && enc_cpl.tag == watch_q)) begin
        offered_q <= 1'b1;
      end
      late_abort_q <= late_abort;
    end
  end

  always_comb begin
    if (rst_n) begin
      // one entry, written while the tag is held
      entry_for_held_tag : assert (!commit_watch || (tag_busy[watch_q] && entries_q == 2'd0));
      // the tag is released only after its entry
      release_after_entry :
      assert (!(release_valid && release_tag == watch_q) || entries_q == 2'd1);
      // an abort of a tag not in flight, or already completed, is counted and goes no further
      free_abort_counted :
      assert (!(abort_valid && abort_tag == watch_q && !tag_busy[watch_q]) || abort_ignored);
      late_abort_dropped : assert (!late_abort_q || !(seq_abort_valid && seq_abort_tag == watch_q));
    end
  end

  always_comb begin
    if (rst_n) begin
      entry_written : cover (commit_watch);
      tag_reused : cover (admit_pass && admit_tag == watch_q && entries_q == 2'd1);
      abort_after_offer : cover (late_abort_q && tag_busy[watch_q]);
      fail_entry_for_held_tag :
      cover (u_cpl.commit && !u_cpl.track_head.from_seq
          && u_cpl.track_head.tag == watch_q && tag_busy[watch_q]);
    end
  end

endmodule
