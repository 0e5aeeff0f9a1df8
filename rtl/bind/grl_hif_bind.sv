module grl_hif_bind;

  bind grl_hif grl_hif_sva u_hif_sva (
      .clk(clk),
      .rst_n(rst_n),
      .tag_busy(tag_busy),
      .jobs(jobs),
      .admit(admit),
      .admit_pass(admit_pass),
      .admit_tag(admit_tag),
      .fail_status(fail_item.req.status),
      .cpl_accept(job_cpl_accept),
      .cpl_accept_tag(job_cpl.tag),
      .fail_valid(fail_valid),
      .release_valid(release_valid),
      .release_tag(release_tag),
      .job_start_valid(hif_ct_job_start_valid),
      .job_valid(hif_seq_job_valid),
      .job_ready(seq_hif_job_ready),
      .job_tag(hif_seq_job.tag),
      .abort_valid(hif_seq_abort_valid),
      .abort_tag(hif_seq_abort_tag),
      .wr_cmd_accept(disp_hif_wr_cmd_valid && hif_disp_wr_cmd_ready),
      .wr_cmd_tag(disp_hif_wr_cmd.tag),
      .wr_cmd_beats(disp_hif_wr_cmd.beats),
      .wr_done_valid(hif_wr_done_valid),
      .wr_beat_accept(disp_hif_wr_beat_valid && hif_disp_wr_beat_ready),
      .wr_beat_last(disp_hif_wr_beat.last),
      .sq_mask(sq_mask),
      .sq_head(sq_head),
      .sq_tail(sq_tail),
      .cq_mask(cq_mask),
      .cq_head(cq_head),
      .cq_tail(cq_tail),
      .enc_col_valid(hif_enc_col_valid),
      .enc_col_ready(enc_hif_col_ready),
      .offers({
        hif_enc_job_valid,
        hif_enc_col_valid,
        hif_enc_out_ready,
        hif_seq_job_valid,
        hif_seq_cpl_ready,
        hif_disp_wr_cmd_ready,
        hif_disp_wr_beat_ready,
        hif_ct_reg_valid,
        apb_pready,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready,
        m_axi_arvalid,
        m_axi_rready,
        hif_seq_abort_valid,
        hif_wr_done_valid,
        hif_ct_job_start_valid,
        hif_ct_job_end_valid,
        irq
      })
  );

  bind grl_hif_tables grl_hif_tables_sva #(
      .WIDEST(WIDEST)
  ) u_tables_sva (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_tables_valid  (regs_tables_valid),
      .regs_tables_write  (regs_tables_write),
      .tables_regs_error  (tables_regs_error),
      .commit             (commit),
      .hif_seq_page_cfg   (hif_seq_page_cfg),
      .hif_comb_llr       (hif_comb_llr),
      .hif_comb_llr_widest(hif_comb_llr_widest)
  );

  bind grl_hif_fetch grl_hif_fetch_sva u_fetch_sva (
      .clk            (clk),
      .rst_n          (rst_n),
      .desc_push      (r_keep),
      .desc_push_ready(desc_push_ready),
      .pending        (pending_q),
      .jobs           (jobs),
      .reads          (reads_q),
      .issue          (issue),
      .r_fire         (r_fire),
      .r_id           (m_axi_rid)
  );

  bind grl_hif_enc grl_hif_enc_sva u_enc_sva (
      .clk        (clk),
      .rst_n      (rst_n),
      .active     (active_q),
      .abort_taken(abort_taken),
      .abort_tag  (abort_tag),
      .offer_load (offer_load),
      .done_tag   (done_tag),
      .ar_valid   (ar_valid),
      .ar_ready   (ar_ready),
      .ar_stop    (u_rd.stop),
      .write_push (write_push),
      .write_room (write_room),
      .r_valid    (r_valid),
      .r_hold     (r_hold),
      .burst_valid(u_rd.burst_valid),
      .burst_stop (u_rd.burst.stop),
      .write_start(u_wr.start),
      .write_tag  (u_wr.info.tag),
      .out_valid  (enc_hif_out_valid),
      .out        (enc_hif_out),
      .b_valid    (b_valid),
      .track_valid(u_wr.track_valid)
  );

  bind grl_hif_cpl grl_hif_cpl_sva u_cpl_sva (
      .clk             (clk),
      .rst_n           (rst_n),
      .item_push       (item_valid_s1),
      .item_push_ready (queue_push_ready),
      .issue           (issue),
      .data_push_ready (data_push_ready),
      .track_push_ready(track_push_ready),
      .b_valid         (b_valid),
      .track_valid     (track_valid),
      .issue_ptr       (issue_ptr_q),
      .tail            (tail_q),
      .cq_head         (cq_head),
      .cq_mask         (cq_mask),
      .cq_clear        (cq_clear),
      .write_error     (error_q)
  );

  // unit ports
  bind grl_hif grl_hs_sva #(
      .WIDTH($bits(grl_pkg::seq_job_t))
  ) u_job_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (hif_seq_job_valid),
      .ready  (seq_hif_job_ready),
      .payload(hif_seq_job)
  );

  bind grl_hif grl_hs_sva #(
      .WIDTH($bits(grl_pkg::cpl_req_t))
  ) u_cpl_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (seq_hif_cpl_valid),
      .ready  (hif_seq_cpl_ready),
      .payload(seq_hif_cpl)
  );

  bind grl_hif grl_hs_sva #(
      .WIDTH($bits(grl_pkg::enc_job_t))
  ) u_enc_job_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (hif_enc_job_valid),
      .ready  (enc_hif_job_ready),
      .payload(hif_enc_job)
  );

  bind grl_hif grl_hs_sva #(
      .WIDTH($bits(grl_pkg::enc_out_t))
  ) u_enc_out_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (enc_hif_out_valid),
      .ready  (hif_enc_out_ready),
      .payload(enc_hif_out)
  );

  bind grl_hif grl_hs_sva #(
      .WIDTH($bits(grl_pkg::cpl_req_t))
  ) u_enc_cpl_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (enc_cpl_valid),
      .ready  (enc_cpl_ready),
      .payload(enc_cpl)
  );

  bind grl_hif grl_hs_sva #(
      .WIDTH(grl_pkg::AXI_ADDR_W + grl_pkg::AXI_LEN_W)
  ) u_enc_aw_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (enc_aw_valid),
      .ready  (enc_aw_ready),
      .payload({enc_aw_addr, enc_aw_len})
  );

  bind grl_hif grl_hs_sva #(
      .WIDTH(grl_pkg::AXI_DATA_W + grl_pkg::AXI_STRB_W)
  ) u_enc_w_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (enc_w_valid),
      .ready  (enc_w_ready),
      .payload({enc_w_data, enc_w_strb})
  );

  bind grl_hif grl_hs_sva #(
      .WIDTH($bits(grl_pkg::wr_cmd_t))
  ) u_wr_cmd_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (disp_hif_wr_cmd_valid),
      .ready  (hif_disp_wr_cmd_ready),
      .payload(disp_hif_wr_cmd)
  );

  bind grl_hif grl_hs_sva #(
      .WIDTH($bits(grl_pkg::wr_beat_t))
  ) u_wr_beat_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (disp_hif_wr_beat_valid),
      .ready  (hif_disp_wr_beat_ready),
      .payload(disp_hif_wr_beat)
  );

  bind grl_hif grl_hs_sva #(
      .WIDTH(1 + grl_pkg::APB_ADDR_W + grl_pkg::APB_DATA_W)
  ) u_ct_reg_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (hif_ct_reg_valid),
      .ready  (ct_hif_reg_ready),
      .payload({hif_ct_reg_write, hif_ct_reg_addr, hif_ct_reg_wdata})
  );

  bind grl_hif_admit grl_hif_admit_sva u_admit_sva (
      .clk               (clk),
      .rst_n             (rst_n),
      .desc_valid_s1     (desc_valid_s1),
      .desc_s1           (desc_s1),
      .load_s2           (load_s2),
      .desc_valid_s2     (desc_valid_s2),
      .desc_s2           (desc_s2),
      .lookup_again_q    (lookup_again_q),
      .held_valid_s2     (held_valid_s2),
      .rec_ready         (rec_ready),
      .admit             (admit),
      .ct_hif_active_bank(ct_hif_active_bank)
  );

  // internal handshakes
  bind grl_hif grl_hs_sva #(
      .WIDTH($bits(grl_hif_pkg::hif_desc_t))
  ) u_desc_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (desc_valid),
      .ready  (desc_ready),
      .payload(desc)
  );

  bind grl_hif grl_hs_sva #(
      .WIDTH(grl_pkg::AXI_ADDR_W + grl_pkg::AXI_LEN_W)
  ) u_pay_aw_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (pay_aw_valid),
      .ready  (pay_aw_ready),
      .payload({pay_aw_addr, pay_aw_len})
  );

  bind grl_hif grl_hs_sva #(
      .WIDTH(grl_pkg::AXI_DATA_W)
  ) u_cpl_w_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cpl_w_valid),
      .ready  (cpl_w_ready),
      .payload(cpl_w_data)
  );

  // bus protocols
  bind grl_hif grl_apb_sva u_apb_sva (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .prdata (apb_prdata),
      .pready (apb_pready),
      .pslverr(apb_pslverr)
  );

  bind grl_hif grl_axi_sva u_axi_sva (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock (m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awqos  (m_axi_awqos),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock (m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arqos  (m_axi_arqos),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  bind grl_hif grl_hs_sva #(
      .WIDTH(AXI_ID_W + AXI_ADDR_W + AXI_LEN_W)
  ) u_fetch_ar_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (fetch_ar_valid),
      .ready  (fetch_ar_ready),
      .payload({fetch_ar_id, fetch_ar_addr, fetch_ar_len})
  );

  bind grl_hif grl_hif_bus_sva u_bus_sva (
      .clk                (clk),
      .rst_n              (rst_n),
      .fatal              (fatal),
      .cq_clear           (cq_clear),
      .cpl_aw_valid       (cpl_aw_valid),
      .cpl_aw_ready       (cpl_aw_ready),
      .cpl_aw_addr        (cpl_aw_addr),
      .enc_ar_valid       (enc_ar_valid),
      .enc_ar_ready       (enc_ar_ready),
      .enc_ar_addr        (enc_ar_addr),
      .enc_ar_len         (enc_ar_len),
      .w_valid            (u_axi_wr.wvalid_q),
      .w_free             (u_axi_wr.w_out_free),
      .w_take             (u_axi_wr.data_beat || u_axi_wr.cpl_beat),
      .skid_valid         (u_axi_wr.skid_valid_q),
      .skid_data          (u_axi_wr.skid_data_q),
      .skid_strb          (u_axi_wr.skid_strb_q),
      .skid_last          (u_axi_wr.skid_last_q),
      .w_data             (u_axi_wr.wdata_q),
      .w_strb             (u_axi_wr.wstrb_q),
      .w_last             (u_axi_wr.wlast_q),
      .order_push         (u_axi_wr.aw_fire),
      .order_push_ready   (u_axi_wr.token_push_ready),
      .enc_admit_valid    (enc_admit_valid),
      .enc_admit_room     (enc_admit_room),
      .enc_done_push      (u_enc.u_wr.done_push),
      .enc_done_push_ready(u_enc.u_wr.done_push_ready)
  );

endmodule
