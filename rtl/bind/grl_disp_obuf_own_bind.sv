module grl_disp_obuf_own_bind;

  bind grl_disp_obuf grl_disp_obuf_own_sva u_disp_obuf_own_sva (
      .clk          (clk),
      .rst_n        (rst_n),
      .state        (state_q),
      .owner        (tag_q),
      .alloc_valid  (alloc_valid),
      .alloc_buf    (alloc_buf),
      .alloc_tag    (alloc_tag),
      .engine_state (eng_state_q),
      .engine_buf   (eng_buf_q),
      .read_issue   (read_issue),
      .wr_cmd_valid (disp_hif_wr_cmd_valid),
      .wr_cmd_tag   (disp_hif_wr_cmd.tag),
      .write_valid  (obuf_write_valid),
      .write_buf    (obuf_write_buf),
      .wr_done_valid(hif_wr_done_valid),
      .wr_done_tag  (hif_wr_done.tag)
  );

endmodule
