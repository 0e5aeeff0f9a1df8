module grl_ct_flip_bind;

  bind grl_code_table grl_ct_flip_sva u_ct_flip_sva (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_valid      (hif_ct_reg_valid),
      .reg_write      (hif_ct_reg_write),
      .reg_addr       (hif_ct_reg_addr),
      .reg_wdata      (hif_ct_reg_wdata),
      .reg_ready      (ct_hif_reg_ready),
      .reg_error      (ct_hif_reg_error),
      .sq_head        (hif_ct_sq_head),
      .sq_tail        (hif_ct_sq_tail),
      .active_bank    (ct_hif_active_bank),
      .job_start_valid(hif_ct_job_start_valid),
      .job_start_bank (hif_ct_job_start_bank),
      .job_end_valid  (hif_ct_job_end_valid),
      .job_end_bank   (hif_ct_job_end_bank),
      .inval_valid    (ct_client_inval_valid),
      .inval_bank     (ct_client_inval_bank)
  );

endmodule
