module grl_seq_bind;

  bind grl_seq grl_seq_sva #(
      .STREAMS(STREAMS)
  ) u_seq_sva (
      .clk                  (clk),
      .rst_n                (rst_n),
      .hif_seq_job_valid    (hif_seq_job_valid),
      .hif_seq_job          (hif_seq_job),
      .seq_hif_job_ready    (seq_hif_job_ready),
      .hif_seq_abort_valid  (hif_seq_abort_valid),
      .hif_seq_abort_tag    (hif_seq_abort_tag),
      .seq_hif_cpl_valid    (seq_hif_cpl_valid),
      .seq_hif_cpl          (seq_hif_cpl),
      .hif_seq_cpl_ready    (hif_seq_cpl_ready),
      .hif_seq_page_cfg     (hif_seq_page_cfg),
      .seq_comb_sense_valid (seq_comb_sense_valid),
      .seq_comb_sense       (seq_comb_sense),
      .comb_seq_sense_ready (comb_seq_sense_ready),
      .comb_seq_done_valid  (comb_seq_done_valid),
      .comb_seq_done        (comb_seq_done),
      .seq_disp_outbuf_valid(seq_disp_outbuf_valid),
      .seq_disp_outbuf      (seq_disp_outbuf),
      .disp_seq_outbuf_ready(disp_seq_outbuf_ready),
      .disp_seq_tag_busy    (disp_seq_tag_busy),
      .comb_seq_fault       (comb_seq_fault),
      .seq_hif_fault        (seq_hif_fault),
      .seq_hif_caught       (seq_hif_caught),
      .entry                (entry),
      .job_valid_s1         (job_valid_s1),
      .job_s1               (job_s1),
      .abort_valid_s1       (abort_valid_s1),
      .abort_tag_s1         (abort_tag_s1),
      .done_valid_s1        (done_valid_s1),
      .done_s1              (done_s1),
      .decode_valid_s1      (decode_valid_s1),
      .decode_s1            (decode_s1),
      .check_valid_s1       (check_valid_s1),
      .check_s1             (check_s1),
      .wr_done_valid_s1     (wr_done_valid_s1),
      .wr_done_s1           (wr_done_s1)
  );

  bind grl_seq_rr grl_seq_rr_sva #(
      .WIDTH(WIDTH)
  ) u_rr_sva (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

endmodule
