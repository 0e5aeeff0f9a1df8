module grl_hdec_own_bind;

  bind grl_hdec grl_hdec_own_sva u_hdec_own_sva (
      .clk         (clk),
      .rst_n       (rst_n),
      .bank_state  (bank_state_q),
      .bank_tag    (bank_tag_q),
      .load_fire   (load_fire),
      .load_bank   (disp_hdec_load.bank),
      .load_first  (disp_hdec_load.first),
      .load_tag    (disp_hdec_load.tag),
      .core_idle   (core_idle),
      .core_bank   (core_bank),
      .core_write  (core_bank_write),
      .core_finish (core_finish_valid),
      .drain_active(drain_active),
      .drain_bank  (drain_bank),
      .done_valid  (hdec_disp_done_valid),
      .done_bank   (hdec_disp_done.bank),
      .done_tag    (hdec_disp_done.tag)
  );

endmodule
