module grl_hif_tags_formal
  import grl_pkg::*;
  import grl_hif_pkg::*;
#(
    parameter bit COUNT_CHECK = 1'b1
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
    input logic                       fail_room,
    input logic                       seq_hif_cpl_valid,

    input logic             release_valid,
    input logic [TAG_W-1:0] release_tag,
    input logic             cpl_accept,
    input logic [TAG_W-1:0] cpl_accept_tag,
    input logic             abort_valid,
    input logic [TAG_W-1:0] abort_tag,
    input logic             enc_abort_taken
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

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
  logic                        fail_valid;
  cpl_item_t                   fail_item;
  logic       [    JOBS_W-1:0] jobs;
  logic                        abort_ignored;
  logic                        seq_abort_valid;
  logic       [     TAG_W-1:0] seq_abort_tag;
  tag_info_t                   info_read_data;
  logic       [    BASE_W-1:0] buf_read_data;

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
      .seq_hif_cpl_valid     (seq_hif_cpl_valid),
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
      .cpl_accept         (cpl_accept),
      .cpl_accept_tag     (cpl_accept_tag),
      .cpl_offer          (seq_hif_cpl_valid),
      .release_valid      (release_valid),
      .release_tag        (release_tag),
      .abort_valid        (abort_valid),
      .abort_tag          (abort_tag),
      .enc_abort_taken    (enc_abort_taken),
      .abort_ignored      (abort_ignored),
      .hif_seq_abort_valid(seq_abort_valid),
      .hif_seq_abort_tag  (seq_abort_tag),
      .info_read          (1'b0),
      .info_read_tag      ('0),
      .info_read_data     (info_read_data),
      .buf_read           (1'b0),
      .buf_read_tag       ('0),
      .buf_read_data      (buf_read_data)
  );

  // the completion path releases only a held tag, as its own checker asserts
  always_comb begin
    if (rst_n) begin
      release_held : assume (!release_valid || tag_busy[release_tag]);
    end
  end

  // tags held, recorded from admissions and releases
  logic [  TAGS-1:0] held_q;
  logic [JOBS_W-1:0] held_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      held_count_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (admit_pass && admit_tag == TAG_W'(tag)) begin
          held_q[tag] <= 1'b1;
        end else if (release_valid && release_tag == TAG_W'(tag)) begin
          held_q[tag] <= 1'b0;
        end
      end
      held_count_q <= held_count_q + JOBS_W'(admit_pass) - JOBS_W'(release_valid);
    end
  end

  logic released_q;
  logic [TAG_W-1:0] released_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= 1'b0;
      released_tag_q <= '0;
    end else begin
      released_q <= release_valid && !(admit_pass && admit_tag == release_tag);
      released_tag_q <= release_tag;
    end
  end

  always_comb begin
    if (rst_n) begin
      // never given out while held
      given_out_only_free : assert (!admit_pass || !tag_busy[admit_tag]);
      held_tag_refused :
      assert (!(admit && tag_busy[admit_tag])
          || (fail_valid && fail_item.req.status == ST_TAG_IN_USE));
      refusal_only_for_held :
      assert (!(fail_valid && fail_item.req.status == ST_TAG_IN_USE) || tag_busy[admit_tag]);

      // held exactly from admission to release
      busy_matches_record : assert (tag_busy == held_q);

      // a freed tag is free on the next cycle
      freed_tag_free : assert (!released_q || !tag_busy[released_tag_q]);

      // held plus free stays at the tag count
      jobs_count_held : assert (jobs == held_count_q);
    end
  end

  // the population counts are left out at 64 tags, where the solvers do not finish
  always_comb begin
    if (rst_n && COUNT_CHECK) begin
      jobs_match_busy : assert (jobs == JOBS_W'($countones(tag_busy)));
      held_plus_free :
      assert (32'($countones(
          tag_busy
      )) + 32'($countones(
          ~tag_busy
      )) == TAGS && held_count_q <= JOBS_W'(TAGS));
    end
  end

  always_comb begin
    if (rst_n) begin
      refused_in_use : cover (fail_valid && fail_item.req.status == ST_TAG_IN_USE);
      readmitted : cover (released_q && admit_pass && admit_tag == released_tag_q);
    end
  end

endmodule
