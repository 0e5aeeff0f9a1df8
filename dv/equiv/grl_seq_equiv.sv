module grl_seq_equiv
  import grl_pkg::*;
(
    input logic clk,

    input logic hif_seq_job_valid,
    input old_pkg::seq_job_t hif_seq_job,
    input logic hif_seq_abort_valid,
    input logic [TAG_W-1:0] hif_seq_abort_tag,
    input logic hif_seq_cpl_ready,
    input old_pkg::page_cfg_t [PAGE_TYPES-1:0] hif_seq_page_cfg,
    input logic comb_seq_sense_ready,
    input logic comb_seq_done_valid,
    input old_pkg::sense_done_t comb_seq_done,
    input logic comb_seq_fault,
    input logic comb_seq_cutting,
    input logic disp_seq_decode_valid,
    input decode_res_t disp_seq_decode,
    input logic disp_seq_check_valid,
    input check_res_t disp_seq_check,
    input logic disp_seq_outbuf_ready,
    input logic [TAGS-1:0] disp_seq_tag_busy,
    input logic hif_wr_done_valid,
    input wr_done_t hif_wr_done,

    // fields release 1.0 did not have, free because the client build must not read them
    input logic job_soft_widest,
    input logic [PAGE_TYPES-1:0][VOFFSET_W-1:0] page_widest_step,
    input logic [PAGE_TYPES-1:0][SYN_WEIGHT_W-1:0] page_widest_threshold,
    input logic [REGIONS-REGIONS_NARROW-1:0][REGION_COUNT_W-1:0] done_regions_upper
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // job, tables and done record of this release
  seq_job_t new_job;
  page_cfg_t [PAGE_TYPES-1:0] new_page_cfg;
  sense_done_t new_done;

  always_comb begin
    new_job.tag = hif_seq_job.tag;
    new_job.code = hif_seq_job.code;
    new_job.stream = hif_seq_job.stream;
    new_job.page_type = hif_seq_job.page_type;
    new_job.wl_group = hif_seq_job.wl_group;
    new_job.flag_stop_default = hif_seq_job.flag_stop_default;
    new_job.flag_start_soft = hif_seq_job.flag_start_soft;
    new_job.flag_soft_wide = hif_seq_job.flag_soft_wide;
    new_job.flag_soft_widest = job_soft_widest;
    new_job.page_addr = hif_seq_job.page_addr;
    new_job.retries = hif_seq_job.retries;
    new_job.budget = hif_seq_job.budget;
    new_job.soft_center = hif_seq_job.soft_center;
    new_job.geom = hif_seq_job.geom;

    for (int unsigned page = 0; page < PAGE_TYPES; page++) begin
      new_page_cfg[page].offsets = hif_seq_page_cfg[page].offsets;
      new_page_cfg[page].soft_step = hif_seq_page_cfg[page].soft_step;
      new_page_cfg[page].wide_threshold = hif_seq_page_cfg[page].wide_threshold;
      new_page_cfg[page].widest_step = page_widest_step[page];
      new_page_cfg[page].widest_threshold = page_widest_threshold[page];
    end

    new_done.tag = comb_seq_done.tag;
    new_done.group_last = comb_seq_done.group_last;
    new_done.error = comb_seq_done.error;
    new_done.ones = comb_seq_done.ones;
    new_done.regions = {done_regions_upper, comb_seq_done.regions};
  end

  // release 1.0
  logic old_job_ready;
  logic old_cpl_valid;
  cpl_req_t old_cpl;
  logic old_sense_valid;
  old_pkg::sense_req_t old_sense;
  logic old_fault;
  logic old_caught;
  logic old_outbuf_valid;
  outbuf_cmd_t old_outbuf;
  logic old_abort_valid;
  logic [TAG_W-1:0] old_abort_tag;

  old_seq #(
      .STREAMS(1)
  ) u_old (
      .clk                  (clk),
      .rst_n                (rst_n),
      .hif_seq_job_valid    (hif_seq_job_valid),
      .hif_seq_job          (hif_seq_job),
      .seq_hif_job_ready    (old_job_ready),
      .hif_seq_abort_valid  (hif_seq_abort_valid),
      .hif_seq_abort_tag    (hif_seq_abort_tag),
      .seq_hif_cpl_valid    (old_cpl_valid),
      .seq_hif_cpl          (old_cpl),
      .hif_seq_cpl_ready    (hif_seq_cpl_ready),
      .hif_seq_page_cfg     (hif_seq_page_cfg),
      .seq_comb_sense_valid (old_sense_valid),
      .seq_comb_sense       (old_sense),
      .comb_seq_sense_ready (comb_seq_sense_ready),
      .comb_seq_done_valid  (comb_seq_done_valid),
      .comb_seq_done        (comb_seq_done),
      .comb_seq_fault       (comb_seq_fault),
      .comb_seq_cutting     (comb_seq_cutting),
      .seq_hif_fault        (old_fault),
      .seq_hif_caught       (old_caught),
      .disp_seq_decode_valid(disp_seq_decode_valid),
      .disp_seq_decode      (disp_seq_decode),
      .disp_seq_check_valid (disp_seq_check_valid),
      .disp_seq_check       (disp_seq_check),
      .seq_disp_outbuf_valid(old_outbuf_valid),
      .seq_disp_outbuf      (old_outbuf),
      .disp_seq_outbuf_ready(disp_seq_outbuf_ready),
      .seq_disp_abort_valid (old_abort_valid),
      .seq_disp_abort_tag   (old_abort_tag),
      .disp_seq_tag_busy    (disp_seq_tag_busy),
      .hif_wr_done_valid    (hif_wr_done_valid),
      .hif_wr_done          (hif_wr_done)
  );

  // this release, one stream
  logic new_job_ready;
  logic new_cpl_valid;
  cpl_req_t new_cpl;
  logic new_sense_valid;
  sense_req_t new_sense;
  logic new_fault;
  logic new_caught;
  logic new_outbuf_valid;
  outbuf_cmd_t new_outbuf;
  logic new_abort_valid;
  logic [TAG_W-1:0] new_abort_tag;

  grl_seq #(
      .STREAMS(1)
  ) u_new (
      .clk                  (clk),
      .rst_n                (rst_n),
      .hif_seq_job_valid    (hif_seq_job_valid),
      .hif_seq_job          (new_job),
      .seq_hif_job_ready    (new_job_ready),
      .hif_seq_abort_valid  (hif_seq_abort_valid),
      .hif_seq_abort_tag    (hif_seq_abort_tag),
      .seq_hif_cpl_valid    (new_cpl_valid),
      .seq_hif_cpl          (new_cpl),
      .hif_seq_cpl_ready    (hif_seq_cpl_ready),
      .hif_seq_page_cfg     (new_page_cfg),
      .seq_comb_sense_valid (new_sense_valid),
      .seq_comb_sense       (new_sense),
      .comb_seq_sense_ready (comb_seq_sense_ready),
      .comb_seq_done_valid  (comb_seq_done_valid),
      .comb_seq_done        (new_done),
      .comb_seq_fault       (comb_seq_fault),
      .comb_seq_cutting     (comb_seq_cutting),
      .seq_hif_fault        (new_fault),
      .seq_hif_caught       (new_caught),
      .disp_seq_decode_valid(disp_seq_decode_valid),
      .disp_seq_decode      (disp_seq_decode),
      .disp_seq_check_valid (disp_seq_check_valid),
      .disp_seq_check       (disp_seq_check),
      .seq_disp_outbuf_valid(new_outbuf_valid),
      .seq_disp_outbuf      (new_outbuf),
      .disp_seq_outbuf_ready(disp_seq_outbuf_ready),
      .seq_disp_abort_valid (new_abort_valid),
      .seq_disp_abort_tag   (new_abort_tag),
      .disp_seq_tag_busy    (disp_seq_tag_busy),
      .hif_wr_done_valid    (hif_wr_done_valid),
      .hif_wr_done          (hif_wr_done)
  );

  // neighbours as the product has them
  // a tag is admitted only when free, reports and write ends name a tag in use, and the combiner
  // ends only senses it has taken
  logic [TAGS-1:0] tag_used_q;
  logic [5:0] senses_open_q;
  logic sense_take;
  logic done_take;

  assign sense_take = new_sense_valid && comb_seq_sense_ready;
  assign done_take  = comb_seq_done_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_used_q <= '0;
      senses_open_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (hif_seq_job_valid && new_job_ready && (hif_seq_job.tag == TAG_W'(tag))) begin
          tag_used_q[tag] <= 1'b1;
        end else if (new_cpl_valid && hif_seq_cpl_ready && (new_cpl.tag == TAG_W'(tag))) begin
          tag_used_q[tag] <= 1'b0;
        end
      end
      senses_open_q <= senses_open_q + 6'(sense_take) - 6'(done_take);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (hif_seq_job_valid) begin
        job_tag_free : assume (!tag_used_q[hif_seq_job.tag]);
      end
      if (disp_seq_decode_valid) begin
        decode_tag_used : assume (tag_used_q[disp_seq_decode.tag]);
      end
      if (disp_seq_check_valid) begin
        check_tag_used : assume (tag_used_q[disp_seq_check.tag]);
      end
      if (hif_wr_done_valid) begin
        write_tag_used : assume (tag_used_q[hif_wr_done.tag]);
      end
      done_after_sense : assume (!comb_seq_done_valid || senses_open_q != '0);
      senses_bounded : assume (!comb_seq_sense_ready || senses_open_q < 6'd16);
    end
  end

  // a sense request within the cycles checked
  always_comb begin
    if (rst_n) begin
      sense_sent : cover (new_sense_valid && old_sense_valid);
    end
  end

  // outputs of both copies
  always_comb begin
    if (rst_n) begin
      job_ready_equal : assert (new_job_ready == old_job_ready);
      cpl_valid_equal : assert (new_cpl_valid == old_cpl_valid);
      sense_valid_equal : assert (new_sense_valid == old_sense_valid);
      fault_equal : assert (new_fault == old_fault);
      caught_equal : assert (new_caught == old_caught);
      outbuf_valid_equal : assert (new_outbuf_valid == old_outbuf_valid);
      abort_valid_equal : assert (new_abort_valid == old_abort_valid);

      if (new_cpl_valid && old_cpl_valid) begin
        cpl_equal : assert (new_cpl == old_cpl);
      end

      if (new_outbuf_valid && old_outbuf_valid) begin
        outbuf_equal : assert (new_outbuf == old_outbuf);
      end

      if (new_abort_valid && old_abort_valid) begin
        abort_tag_equal : assert (new_abort_tag == old_abort_tag);
      end

      if (new_sense_valid && old_sense_valid) begin
        sense_fields_equal :
        assert (new_sense.req.tag == old_sense.req.tag
            && new_sense.req.page_addr == old_sense.req.page_addr
            && new_sense.req.page_type == old_sense.req.page_type
            && new_sense.req.wl_group == old_sense.req.wl_group
            && new_sense.req.voffset == old_sense.req.voffset
            && new_sense.req.position[2:0] == old_sense.req.position
            && new_sense.req.group_size[2:0] == old_sense.req.group_size
            && new_sense.req.beats == old_sense.req.beats
            && new_sense.code == old_sense.code
            && new_sense.geom == old_sense.geom
            && new_sense.is_soft == old_sense.is_soft);
        // a sense outside its group (position not below the group size) is garbage in both
        // releases, and the high bits are compared only for senses inside one
        if (old_sense.req.position < old_sense.req.group_size) begin
          sense_high_zero :
          assert (new_sense.req.position[3] == 1'b0 && new_sense.req.group_size[3] == 1'b0);
        end
      end
    end
  end

endmodule
