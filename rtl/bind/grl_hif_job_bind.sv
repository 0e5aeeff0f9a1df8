module grl_hif_job_bind;

  bind grl_hif grl_hif_job_sva u_hif_job_sva (
      .clk            (clk),
      .rst_n          (rst_n),
      .tag_busy       (tag_busy),
      .admit_pass     (admit_pass),
      .admit_tag      (admit_tag),
      .entry_commit   (u_cpl.commit),
      .entry_from_seq (u_cpl.track_head.from_seq),
      .entry_tag      (u_cpl.track_head.tag),
      .release_valid  (release_valid),
      .release_tag    (release_tag),
      .seq_cpl_valid  (seq_hif_cpl_valid),
      .seq_cpl_tag    (seq_hif_cpl.tag),
      .enc_cpl_valid  (enc_cpl_valid),
      .enc_cpl_tag    (enc_cpl.tag),
      .abort_valid    (abort_valid),
      .abort_tag      (abort_tag),
      .abort_ignored  (abort_ignored),
      .seq_abort_valid(hif_seq_abort_valid),
      .seq_abort_tag  (hif_seq_abort_tag)
  );

endmodule
