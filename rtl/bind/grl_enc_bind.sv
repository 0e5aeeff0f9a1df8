module grl_enc_bind;

  bind grl_enc grl_enc_sva u_enc_sva (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_valid      (hif_enc_job_valid),
      .job_ready      (enc_hif_job_ready),
      .job_tag        (hif_enc_job.tag),
      .col_valid      (hif_enc_col_valid),
      .col_ready      (enc_hif_col_ready),
      .col            (hif_enc_col),
      .out_valid      (enc_hif_out_valid),
      .out_ready      (hif_enc_out_ready),
      .out            (enc_hif_out),
      .set_busy       (set_busy_q),
      .set_filling    (set_filling_q),
      .set_full       (set_full_q),
      .reserve_ptr    (reserve_ptr_q),
      .fill_ptr       (fill_ptr_q),
      .parity_ptr     (parity_ptr_q),
      .fill_code      (set_code_q[fill_ptr_q]),
      .acc_valid      (valid_s4),
      .acc_set        (set_s4),
      .parity_start   (parity_start),
      .parity_done    (parity_done),
      .parity_done_set(parity_done_set),
      .copy_in_use    (copy_in_use),
      .load_start     (load_start),
      .load_busy      (load_busy),
      .load_victim    (u_copies.victim)
  );

  bind grl_enc grl_hs_sva #(
      .WIDTH($bits(grl_pkg::enc_job_t))
  ) u_job_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (hif_enc_job_valid),
      .ready  (enc_hif_job_ready),
      .payload(hif_enc_job)
  );

  bind grl_enc grl_hs_sva #(
      .WIDTH($bits(grl_pkg::enc_col_t))
  ) u_col_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (hif_enc_col_valid),
      .ready  (enc_hif_col_ready),
      .payload(hif_enc_col)
  );

  bind grl_enc grl_hs_sva #(
      .WIDTH($bits(grl_pkg::enc_out_t))
  ) u_out_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (enc_hif_out_valid),
      .ready  (hif_enc_out_ready),
      .payload(enc_hif_out)
  );

  bind grl_enc grl_hs_sva #(
      .WIDTH($bits(grl_pkg::ct_load_req_t))
  ) u_load_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (enc_ct_load_valid),
      .ready  (ct_enc_load_ready),
      .payload(enc_ct_load_req)
  );

endmodule
