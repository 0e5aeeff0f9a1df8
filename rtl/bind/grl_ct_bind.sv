module grl_ct_bind;

  bind grl_code_table grl_ct_sva u_ct_sva (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .hif_ct_reg_valid      (hif_ct_reg_valid),
      .hif_ct_reg_write      (hif_ct_reg_write),
      .hif_ct_reg_addr       (hif_ct_reg_addr),
      .hif_ct_reg_wdata      (hif_ct_reg_wdata),
      .ct_hif_reg_ready      (ct_hif_reg_ready),
      .ct_hif_reg_error      (ct_hif_reg_error),
      .hif_ct_sq_head        (hif_ct_sq_head),
      .ct_hif_active_bank    (ct_hif_active_bank),
      .hif_ct_rec_ref        (hif_ct_rec_ref),
      .ct_hif_rec            (ct_hif_rec),
      .hif_ct_job_start_valid(hif_ct_job_start_valid),
      .hif_ct_job_start_bank (hif_ct_job_start_bank),
      .hif_ct_job_end_valid  (hif_ct_job_end_valid),
      .hif_ct_job_end_bank   (hif_ct_job_end_bank),
      .client_ct_load_valid  (client_ct_load_valid),
      .client_ct_load_req    (client_ct_load_req),
      .ct_client_load_ready  (ct_client_load_ready),
      .ct_client_beat_valid  (ct_client_beat_valid),
      .ct_client_beat        (ct_client_beat),
      .ct_client_rec         (ct_client_rec),
      .ct_client_inval_valid (ct_client_inval_valid),
      .ct_client_inval_bank  (ct_client_inval_bank),
      .active_q              (active_q),
      .pending_q             (pending_q),
      .flip_point_q          (flip_point_q),
      .count_q               (count_q),
      .bank_q                (bank_q),
      .data_accept           (data_accept),
      .regs_ram_use_s1       (regs_ram_use_s1),
      .load_ram_enable       (load_ram_enable),
      .record_q              (record_q)
  );

endmodule
