module grl_stats_bind;

  bind grl_stats grl_stats_sva #(
      .STREAMS(STREAMS)
  ) u_stats_sva (
      .clk                  (clk),
      .rst_n                (rst_n),
      .hif_stats_reg_valid  (hif_stats_reg_valid),
      .hif_stats_reg_write  (hif_stats_reg_write),
      .hif_stats_reg_addr   (hif_stats_reg_addr),
      .stats_hif_reg_ready  (stats_hif_reg_ready),
      .stats_hif_reg_error  (stats_hif_reg_error),
      .seq_stats_cpl_valid  (seq_stats_cpl_valid),
      .seq_stats_sense_valid(seq_stats_sense_valid),
      .seq_stats_sense      (seq_stats_sense),
      .stream_groups_full   (stream_groups_full),
      .snapshot             (snapshot),
      .clear                (clear)
  );

endmodule
