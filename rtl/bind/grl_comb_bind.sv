module grl_comb_bind;

  bind grl_comb grl_comb_sva #(
      .WIDEST       (WIDEST),
      .QUEUE_DEPTH  (QUEUE_DEPTH),
      .TABLE_ENTRIES(TABLE_ENTRIES)
  ) u_comb_sva (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_comb_sense_valid(seq_comb_sense_valid),
      .seq_comb_sense      (seq_comb_sense),
      .comb_seq_sense_ready(comb_seq_sense_ready),
      .comb_seq_done_valid (comb_seq_done_valid),
      .comb_seq_done       (comb_seq_done),
      .nand_req_valid      (nand_req_valid),
      .nand_req_ready      (nand_req_ready),
      .nand_req            (nand_req),
      .nand_data_valid     (nand_data_valid),
      .nand_data_ready     (nand_data_ready),
      .nand_data           (nand_data),
      .comb_disp_col_valid (comb_disp_col_valid),
      .comb_disp_col       (comb_disp_col),
      .disp_comb_col_ready (disp_comb_col_ready),
      .queue_count         (queue_count),
      .head_tag            (queue_head.tag),
      .head_beats          (queue_head.beats),
      .head_position       (queue_head.position),
      .head_group_size     (queue_head.group_size),
      .head_page_type      (queue_head.page_type),
      .head_wl_group       (queue_head.wl_group),
      .beat_count          (beat_q),
      .head_is_soft        (queue_head.is_soft),
      .table_latched       (table_q),
      .col_push_valid      (col_push_valid),
      .col_push_ready      (col_push_ready),
      .hif_comb_llr        (hif_comb_llr),
      .hif_comb_llr_widest (hif_comb_llr_widest),
      .hif_comb_timeout    (hif_comb_timeout),
      .hif_comb_fault_clear(hif_comb_fault_clear),
      .comb_seq_fault      (comb_seq_fault),
      .comb_seq_cutting    (comb_seq_cutting),
      .stall_count         (stall_count),
      .limit_reached       (limit_reached),
      .req_offered         (req_offered),
      .cut_fill_take       (cut_fill_take),
      .cut_drop            (cut_drop)
  );

endmodule
