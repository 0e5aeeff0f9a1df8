module grl_chk_bind;

  bind grl_chk grl_chk_sva u_chk_sva (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .disp_chk_col_valid    (disp_chk_col_valid),
      .disp_chk_col          (disp_chk_col),
      .chk_disp_col_ready    (chk_disp_col_ready),
      .chk_disp_verdict_valid(chk_disp_verdict_valid),
      .chk_disp_verdict      (chk_disp_verdict),
      .chk_ct_load_valid     (chk_ct_load_valid),
      .chk_ct_load_req       (chk_ct_load_req),
      .ct_chk_load_ready     (ct_chk_load_ready),
      .ct_chk_beat_valid     (ct_chk_beat_valid),
      .ct_chk_beat           (ct_chk_beat),
      .ct_chk_rec            (ct_chk_rec),
      .fire                  (fire),
      .straddle              (straddle),
      .slot_final            (slot_final),
      .column_done           (column_done),
      .edge1_valid           (edge1_valid),
      .edge0                 (edge0),
      .edge1                 (edge1),
      .window_col            (window_q.col),
      .window_last           (window_q.last),
      .head_col              (head.col),
      .load_busy             (load_busy)
  );

endmodule
