module grl_disp_bind;

  bind grl_disp grl_disp_sva #(
      .STREAMS(STREAMS),
      .CORES  (CORES)
  ) u_disp_sva (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .comb_disp_col_valid   (comb_disp_col_valid),
      .comb_disp_col         (comb_disp_col),
      .disp_comb_col_ready   (disp_comb_col_ready),
      .disp_hdec_load_valid  (disp_hdec_load_valid),
      .disp_hdec_load        (disp_hdec_load),
      .hdec_disp_load_ready  (hdec_disp_load_ready),
      .hdec_disp_bank_free   (hdec_disp_bank_free),
      .hdec_disp_done_valid  (hdec_disp_done_valid),
      .hdec_disp_done        (hdec_disp_done),
      .disp_hdec_done_ready  (disp_hdec_done_ready),
      .disp_hdec_cmd_valid   (disp_hdec_cmd_valid),
      .disp_hdec_cmd         (disp_hdec_cmd),
      .hdec_disp_cmd_ready   (hdec_disp_cmd_ready),
      .hdec_disp_drain_valid (hdec_disp_drain_valid),
      .hdec_disp_drain       (hdec_disp_drain),
      .disp_hdec_drain_ready (disp_hdec_drain_ready),
      .disp_sdec_load_valid  (disp_sdec_load_valid),
      .disp_sdec_load        (disp_sdec_load),
      .sdec_disp_load_ready  (sdec_disp_load_ready),
      .sdec_disp_bank_free   (sdec_disp_bank_free),
      .sdec_disp_done_valid  (sdec_disp_done_valid),
      .sdec_disp_done        (sdec_disp_done),
      .disp_sdec_done_ready  (disp_sdec_done_ready),
      .disp_sdec_cmd_valid   (disp_sdec_cmd_valid),
      .disp_sdec_cmd         (disp_sdec_cmd),
      .sdec_disp_cmd_ready   (sdec_disp_cmd_ready),
      .sdec_disp_drain_valid (sdec_disp_drain_valid),
      .sdec_disp_drain       (sdec_disp_drain),
      .disp_sdec_drain_ready (disp_sdec_drain_ready),
      .disp_chk_col_valid    (disp_chk_col_valid),
      .disp_chk_col          (disp_chk_col),
      .chk_disp_col_ready    (chk_disp_col_ready),
      .chk_disp_verdict_valid(chk_disp_verdict_valid),
      .chk_disp_verdict      (chk_disp_verdict),
      .seq_disp_outbuf_valid (seq_disp_outbuf_valid),
      .seq_disp_outbuf       (seq_disp_outbuf),
      .disp_seq_outbuf_ready (disp_seq_outbuf_ready),
      .disp_seq_tag_busy     (disp_seq_tag_busy),
      .disp_hif_wr_cmd_valid (disp_hif_wr_cmd_valid),
      .disp_hif_wr_cmd       (disp_hif_wr_cmd),
      .hif_disp_wr_cmd_ready (hif_disp_wr_cmd_ready),
      .disp_hif_wr_beat_valid(disp_hif_wr_beat_valid),
      .disp_hif_wr_beat      (disp_hif_wr_beat),
      .hif_disp_wr_beat_ready(hif_disp_wr_beat_ready),
      .hif_wr_done_valid     (hif_wr_done_valid),
      .hif_wr_done           (hif_wr_done),
      .load_grant_valid      (load_grant_valid),
      .load_grant_dec        (load_grant_dec),
      .load_grant_bank       (load_grant_bank),
      .load_grant_tag        (load_grant_tag),
      .bank_state            (bank_state),
      .bank_tag              (bank_tag),
      .dec_bank_free         (dec_bank_free),
      .drain_src             (drain_src_q),
      .obuf_state            (obuf_state),
      .obuf_tag              (obuf_tag),
      .drain_busy            (drain_busy),
      .drain_start_valid     (drain_start_valid),
      .obuf_write_valid      (obuf_write_valid),
      .obuf_write_buf        (obuf_write_buf),
      .obuf_write_addr       (obuf_write_addr),
      .obuf_beats_valid      (obuf_beats_valid),
      .obuf_beats            (obuf_beats),
      .obuf_checked_valid    (obuf_checked_valid),
      .obuf_checked_buf      (obuf_checked_buf)
  );

  bind grl_disp_load grl_disp_load_sva #(
      .STREAMS(STREAMS),
      .DEC_W  (DEC_W)
  ) u_disp_load_sva (
      .clk       (clk),
      .rst_n     (rst_n),
      .active    (active_q),
      .dec       (dec_q),
      .bank      (bank_q),
      .head_valid(in_pop_valid),
      .head      (in_pop_data)
  );

  bind grl_disp_obuf grl_disp_obuf_sva u_disp_obuf_sva (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_valid     (read_valid_s1),
      .beat_push_ready(beat_push_ready)
  );

endmodule
