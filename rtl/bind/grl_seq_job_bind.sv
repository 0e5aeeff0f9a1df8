module grl_seq_job_bind;

  bind grl_seq grl_seq_job_sva #(
      .STREAMS(STREAMS)
  ) u_seq_job_sva (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_take     (hif_seq_job_valid && seq_hif_job_ready),
      .job_tag      (hif_seq_job.tag),
      .job_budget   (hif_seq_job.budget),
      .sense_valid  (seq_comb_sense_valid),
      .sense_take   (seq_comb_sense_valid & comb_seq_sense_ready),
      .sense        (seq_comb_sense),
      .done_valid   (comb_seq_done_valid),
      .done         (comb_seq_done),
      .decode_valid (disp_seq_decode_valid),
      .decode       (disp_seq_decode),
      .check_valid  (disp_seq_check_valid),
      .check_tag    (disp_seq_check.tag),
      .outbuf_valid (seq_disp_outbuf_valid),
      .outbuf_take  (seq_disp_outbuf_valid && disp_seq_outbuf_ready),
      .outbuf       (seq_disp_outbuf),
      .wr_done_valid(hif_wr_done_valid),
      .wr_done_tag  (hif_wr_done.tag),
      .tag_busy     (disp_seq_tag_busy),
      .entry        (entry),
      .cpl_valid    (seq_hif_cpl_valid),
      .cpl_take     (seq_hif_cpl_valid && hif_seq_cpl_ready),
      .cpl_tag      (seq_hif_cpl.tag)
  );

endmodule
