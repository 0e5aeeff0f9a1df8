module grl_hif
  import grl_pkg::*;
  import grl_hif_pkg::*;
#(
    parameter bit ENTERPRISE = 1'b0,
    localparam int unsigned STREAMS = ENTERPRISE ? 2 : 1
) (
    input logic clk,
    input logic rst_n,

    // apb4 register port
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_STRB_W-1:0] apb_pstrb,
    input  logic [APB_PROT_W-1:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // axi4 master
    output logic [   AXI_ID_W-1:0] m_axi_awid,
    output logic [ AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] m_axi_awlen,
    output logic [ AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [AXI_BURST_W-1:0] m_axi_awburst,
    output logic                   m_axi_awlock,
    output logic [AXI_CACHE_W-1:0] m_axi_awcache,
    output logic [ AXI_PROT_W-1:0] m_axi_awprot,
    output logic [  AXI_QOS_W-1:0] m_axi_awqos,
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic [ AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    input  logic [   AXI_ID_W-1:0] m_axi_bid,
    input  logic [ AXI_RESP_W-1:0] m_axi_bresp,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    output logic [   AXI_ID_W-1:0] m_axi_arid,
    output logic [ AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [  AXI_LEN_W-1:0] m_axi_arlen,
    output logic [ AXI_SIZE_W-1:0] m_axi_arsize,
    output logic [AXI_BURST_W-1:0] m_axi_arburst,
    output logic                   m_axi_arlock,
    output logic [AXI_CACHE_W-1:0] m_axi_arcache,
    output logic [ AXI_PROT_W-1:0] m_axi_arprot,
    output logic [  AXI_QOS_W-1:0] m_axi_arqos,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    input  logic [   AXI_ID_W-1:0] m_axi_rid,
    input  logic [ AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [ AXI_RESP_W-1:0] m_axi_rresp,
    input  logic                   m_axi_rlast,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,

    output logic irq,

    // sequencer
    output logic                       hif_seq_job_valid,
    output seq_job_t                   hif_seq_job,
    input  logic                       seq_hif_job_ready,
    output logic                       hif_seq_abort_valid,
    output logic      [     TAG_W-1:0] hif_seq_abort_tag,
    input  logic                       seq_hif_cpl_valid,
    input  cpl_req_t                   seq_hif_cpl,
    output logic                       hif_seq_cpl_ready,
    output page_cfg_t [PAGE_TYPES-1:0] hif_seq_page_cfg,

    // llr tables to the combiners
    output llr_table_t [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_GROUPS-1:0] hif_comb_llr,
    output llr_table_widest_t [PAGE_TYPES-1:0][WL_GROUPS-1:0] hif_comb_llr_widest,

    // nand channel time-out
    output logic [NAND_TIMEOUT_W-1:0] hif_comb_timeout,
    output logic [       STREAMS-1:0] hif_comb_fault_clear,
    input  logic [       STREAMS-1:0] seq_hif_fault,
    input  logic [       STREAMS-1:0] seq_hif_caught,

    // payload writes
    input  logic     disp_hif_wr_cmd_valid,
    input  wr_cmd_t  disp_hif_wr_cmd,
    output logic     hif_disp_wr_cmd_ready,
    input  logic     disp_hif_wr_beat_valid,
    input  wr_beat_t disp_hif_wr_beat,
    output logic     hif_disp_wr_beat_ready,
    output logic     hif_wr_done_valid,
    output wr_done_t hif_wr_done,

    // encoder
    output logic     hif_enc_job_valid,
    output enc_job_t hif_enc_job,
    input  logic     enc_hif_job_ready,
    output logic     hif_enc_col_valid,
    output enc_col_t hif_enc_col,
    // unused because the encoder takes every column of a job that holds a set, as the bound
    // checker asserts
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     enc_hif_col_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     enc_hif_out_valid,
    input  enc_out_t enc_hif_out,
    output logic     hif_enc_out_ready,

    // code table
    output logic                  hif_ct_reg_valid,
    output logic                  hif_ct_reg_write,
    output logic [APB_ADDR_W-1:0] hif_ct_reg_addr,
    output logic [APB_DATA_W-1:0] hif_ct_reg_wdata,
    input  logic                  ct_hif_reg_ready,
    input  logic [APB_DATA_W-1:0] ct_hif_reg_rdata,
    input  logic                  ct_hif_reg_error,

    // statistics register bus
    output logic                  hif_stats_reg_valid,
    output logic                  hif_stats_reg_write,
    output logic [APB_ADDR_W-1:0] hif_stats_reg_addr,
    output logic [APB_DATA_W-1:0] hif_stats_reg_wdata,
    input  logic                  stats_hif_reg_ready,
    input  logic [APB_DATA_W-1:0] stats_hif_reg_rdata,
    input  logic                  stats_hif_reg_error,

    // code table banks and records
    output logic      [SQ_INDEX_W-1:0] hif_ct_sq_head,
    output logic      [SQ_INDEX_W-1:0] hif_ct_sq_tail,
    input  logic                       ct_hif_active_bank,
    output code_ref_t                  hif_ct_rec_ref,
    input  code_rec_t                  ct_hif_rec,
    output logic                       hif_ct_job_start_valid,
    output logic                       hif_ct_job_start_bank,
    output logic                       hif_ct_job_end_valid,
    output logic                       hif_ct_job_end_bank
);

  // configuration and status
  logic ctrl_enable;
  logic fatal;
  logic [BASE_W-1:0] sq_base;
  logic [RING_IDX_W-1:0] sq_mask;
  logic [RING_IDX_W-1:0] sq_tail;
  logic [RING_IDX_W-1:0] sq_head;
  logic sq_clear;
  logic [BASE_W-1:0] cq_base;
  logic [RING_IDX_W-1:0] cq_mask;
  logic [RING_IDX_W-1:0] cq_head;
  logic [RING_IDX_W-1:0] cq_tail;
  logic cq_phase;
  logic cq_clear;
  logic fetch_error_set;
  logic cpl_error_set;
  logic cpl_int_set;
  logic [JOBS_W-1:0] jobs;
  logic status_busy;
  logic fetch_busy;
  logic cpl_busy;
  logic wr_busy;
  logic axi_wr_busy;
  logic axi_rd_busy;
  logic enc_busy;

  // fetch and admission
  logic desc_valid;
  hif_desc_t desc;
  logic desc_ready;
  logic admit;
  logic admit_pass;
  logic [TAG_W-1:0] admit_tag;
  tag_info_t admit_info;
  logic [BASE_W-1:0] admit_buf_base;
  logic [TAGS-1:0] tag_busy;
  logic fail_room;
  logic fail_valid;
  cpl_item_t fail_item;
  logic enc_admit_valid;
  enc_entry_t enc_admit_job;
  logic enc_admit_room;

  // job completions
  logic enc_cpl_valid;
  cpl_req_t enc_cpl;
  logic enc_cpl_ready;
  logic job_cpl_valid;
  cpl_req_t job_cpl;
  logic job_cpl_ready;
  logic job_cpl_accept;
  logic grant_enc_cpl;
  logic prefer_enc_cpl_q;

  // tags and abort
  logic abort_valid;
  logic [TAG_W-1:0] abort_tag;
  logic abort_ignored;
  logic enc_abort_taken;
  logic cpl_accept;
  logic release_valid;
  logic [TAG_W-1:0] release_tag;
  logic info_read;
  logic [TAG_W-1:0] info_read_tag;
  tag_info_t info_read_data;
  logic buf_read;
  logic [TAG_W-1:0] buf_read_tag;
  logic [BASE_W-1:0] buf_read_data;

  // write clients
  logic cpl_aw_valid;
  logic [AXI_ADDR_W-1:0] cpl_aw_addr;
  logic cpl_aw_ready;
  logic cpl_w_valid;
  logic [AXI_DATA_W-1:0] cpl_w_data;
  logic cpl_w_ready;
  logic cpl_b_valid;
  logic pay_aw_valid;
  logic [AXI_ADDR_W-1:0] pay_aw_addr;
  logic [AXI_LEN_W-1:0] pay_aw_len;
  logic pay_aw_ready;
  logic pay_b_valid;
  logic [AXI_RESP_W-1:0] b_resp;
  logic enc_aw_valid;
  logic [AXI_ADDR_W-1:0] enc_aw_addr;
  logic [AXI_LEN_W-1:0] enc_aw_len;
  logic enc_aw_ready;
  logic enc_w_valid;
  logic [AXI_DATA_W-1:0] enc_w_data;
  logic [AXI_STRB_W-1:0] enc_w_strb;
  logic enc_w_ready;
  logic enc_w_skid;
  logic enc_b_valid;

  // read clients
  logic [AXI_ID_W-1:0] fetch_ar_id;
  logic [AXI_ADDR_W-1:0] fetch_ar_addr;
  logic [AXI_LEN_W-1:0] fetch_ar_len;
  logic fetch_ar_valid;
  logic fetch_ar_ready;
  logic fetch_r_ready;
  logic fetch_r_valid;
  logic enc_ar_valid;
  logic [AXI_ADDR_W-1:0] enc_ar_addr;
  logic [AXI_LEN_W-1:0] enc_ar_len;
  logic enc_ar_ready;
  logic enc_r_hold;
  logic enc_r_valid;

  // protection bits unused
  logic unused_pprot;
  assign unused_pprot = ^apb_pprot;

  assign status_busy = fetch_busy || cpl_busy || wr_busy || axi_wr_busy || axi_rd_busy || enc_busy
      || (jobs != '0);

  grl_hif_regs #(
      .STREAMS(STREAMS)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .apb_prdata         (apb_prdata),
      .apb_pready         (apb_pready),
      .apb_pslverr        (apb_pslverr),
      .hif_ct_reg_valid   (hif_ct_reg_valid),
      .hif_ct_reg_write   (hif_ct_reg_write),
      .hif_ct_reg_addr    (hif_ct_reg_addr),
      .hif_ct_reg_wdata   (hif_ct_reg_wdata),
      .ct_hif_reg_ready   (ct_hif_reg_ready),
      .ct_hif_reg_rdata   (ct_hif_reg_rdata),
      .ct_hif_reg_error   (ct_hif_reg_error),
      .hif_stats_reg_valid(hif_stats_reg_valid),
      .hif_stats_reg_write(hif_stats_reg_write),
      .hif_stats_reg_addr (hif_stats_reg_addr),
      .hif_stats_reg_wdata(hif_stats_reg_wdata),
      .stats_hif_reg_ready(stats_hif_reg_ready),
      .stats_hif_reg_rdata(stats_hif_reg_rdata),
      .stats_hif_reg_error(stats_hif_reg_error),
      .status_busy        (status_busy),
      .status_jobs        (jobs),
      .sq_head            (sq_head),
      .cq_tail            (cq_tail),
      .cq_phase           (cq_phase),
      .fetch_error_set    (fetch_error_set),
      .cpl_error_set      (cpl_error_set),
      .cpl_int_set        (cpl_int_set),
      .abort_ignored_inc  (abort_ignored),
      .nand_fault         (seq_hif_fault),
      .nand_caught        (seq_hif_caught),
      .nand_timeout       (hif_comb_timeout),
      .nand_fault_clear   (hif_comb_fault_clear),
      .ctrl_enable        (ctrl_enable),
      .fatal              (fatal),
      .sq_base            (sq_base),
      .sq_mask            (sq_mask),
      .sq_tail            (sq_tail),
      .sq_clear           (sq_clear),
      .cq_base            (cq_base),
      .cq_mask            (cq_mask),
      .cq_head            (cq_head),
      .cq_clear           (cq_clear),
      .abort_valid        (abort_valid),
      .abort_tag          (abort_tag),
      .hif_seq_page_cfg   (hif_seq_page_cfg),
      .hif_comb_llr       (hif_comb_llr),
      .hif_comb_llr_widest(hif_comb_llr_widest),
      .irq                (irq)
  );

  grl_hif_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_enable    (ctrl_enable),
      .fatal          (fatal),
      .sq_base        (sq_base),
      .sq_mask        (sq_mask),
      .sq_tail        (sq_tail),
      .sq_clear       (sq_clear),
      .jobs           (jobs),
      .admit          (admit),
      .m_axi_arid     (fetch_ar_id),
      .m_axi_araddr   (fetch_ar_addr),
      .m_axi_arlen    (fetch_ar_len),
      .m_axi_arvalid  (fetch_ar_valid),
      .m_axi_arready  (fetch_ar_ready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (fetch_r_valid),
      .m_axi_rready   (fetch_r_ready),
      .desc_valid     (desc_valid),
      .desc           (desc),
      .desc_ready     (desc_ready),
      .fetch_error_set(fetch_error_set),
      .busy           (fetch_busy)
  );

  grl_hif_admit #(
      .STREAMS(STREAMS)
  ) u_admit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .desc_valid            (desc_valid),
      .desc                  (desc),
      .desc_ready            (desc_ready),
      .sq_mask               (sq_mask),
      .sq_clear              (sq_clear),
      .sq_head               (sq_head),
      .ct_hif_active_bank    (ct_hif_active_bank),
      .hif_ct_rec_ref        (hif_ct_rec_ref),
      .ct_hif_rec            (ct_hif_rec),
      .hif_ct_job_start_valid(hif_ct_job_start_valid),
      .hif_ct_job_start_bank (hif_ct_job_start_bank),
      .tag_busy              (tag_busy),
      .admit                 (admit),
      .admit_pass            (admit_pass),
      .admit_tag             (admit_tag),
      .admit_info            (admit_info),
      .admit_buf_base        (admit_buf_base),
      .hif_seq_job_valid     (hif_seq_job_valid),
      .hif_seq_job           (hif_seq_job),
      .seq_hif_job_ready     (seq_hif_job_ready),
      .enc_admit_valid       (enc_admit_valid),
      .enc_admit_job         (enc_admit_job),
      .enc_admit_room        (enc_admit_room),
      .fail_room             (fail_room),
      .seq_hif_cpl_valid     (job_cpl_valid),
      .fail_valid            (fail_valid),
      .fail_item             (fail_item)
  );

  grl_hif_tags u_tags (
      .clk                (clk),
      .rst_n              (rst_n),
      .admit_valid        (admit_pass),
      .admit_tag          (admit_tag),
      .admit_info         (admit_info),
      .admit_buf_base     (admit_buf_base),
      .tag_busy           (tag_busy),
      .jobs               (jobs),
      .job_offer          (hif_seq_job_valid),
      .job_accept         (hif_seq_job_valid && seq_hif_job_ready),
      .job_accept_tag     (hif_seq_job.tag),
      .cpl_accept         (cpl_accept),
      .cpl_accept_tag     (seq_hif_cpl.tag),
      .cpl_offer          (seq_hif_cpl_valid),
      .release_valid      (release_valid),
      .release_tag        (release_tag),
      .abort_valid        (abort_valid),
      .abort_tag          (abort_tag),
      .enc_abort_taken    (enc_abort_taken),
      .abort_ignored      (abort_ignored),
      .hif_seq_abort_valid(hif_seq_abort_valid),
      .hif_seq_abort_tag  (hif_seq_abort_tag),
      .info_read          (info_read),
      .info_read_tag      (info_read_tag),
      .info_read_data     (info_read_data),
      .buf_read           (buf_read),
      .buf_read_tag       (buf_read_tag),
      .buf_read_data      (buf_read_data)
  );

  grl_hif_cpl u_cpl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fatal               (fatal),
      .cq_base             (cq_base),
      .cq_mask             (cq_mask),
      .cq_head             (cq_head),
      .cq_clear            (cq_clear),
      .cq_tail             (cq_tail),
      .cq_phase            (cq_phase),
      .seq_hif_cpl_valid   (job_cpl_valid),
      .seq_hif_cpl         (job_cpl),
      .hif_seq_cpl_ready   (job_cpl_ready),
      .cpl_accept          (job_cpl_accept),
      .fail_room           (fail_room),
      .fail_valid          (fail_valid),
      .fail_item           (fail_item),
      .info_read           (info_read),
      .info_read_tag       (info_read_tag),
      .info_read_data      (info_read_data),
      .aw_valid            (cpl_aw_valid),
      .aw_addr             (cpl_aw_addr),
      .aw_ready            (cpl_aw_ready),
      .w_valid             (cpl_w_valid),
      .w_data              (cpl_w_data),
      .w_ready             (cpl_w_ready),
      .b_valid             (cpl_b_valid),
      .b_resp              (b_resp),
      .cpl_int_set         (cpl_int_set),
      .cpl_error_set       (cpl_error_set),
      .release_valid       (release_valid),
      .release_tag         (release_tag),
      .hif_ct_job_end_valid(hif_ct_job_end_valid),
      .hif_ct_job_end_bank (hif_ct_job_end_bank),
      .busy                (cpl_busy)
  );

  grl_hif_wr u_wr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .disp_hif_wr_cmd_valid(disp_hif_wr_cmd_valid),
      .disp_hif_wr_cmd      (disp_hif_wr_cmd),
      .hif_disp_wr_cmd_ready(hif_disp_wr_cmd_ready),
      .buf_read             (buf_read),
      .buf_read_tag         (buf_read_tag),
      .buf_read_data        (buf_read_data),
      .aw_valid             (pay_aw_valid),
      .aw_addr              (pay_aw_addr),
      .aw_len               (pay_aw_len),
      .aw_ready             (pay_aw_ready),
      .b_valid              (pay_b_valid),
      .b_resp               (b_resp),
      .hif_wr_done_valid    (hif_wr_done_valid),
      .hif_wr_done          (hif_wr_done),
      .busy                 (wr_busy)
  );

  grl_hif_axi_wr u_axi_wr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pay_aw_valid          (pay_aw_valid),
      .pay_aw_addr           (pay_aw_addr),
      .pay_aw_len            (pay_aw_len),
      .pay_aw_ready          (pay_aw_ready),
      .disp_hif_wr_beat_valid(disp_hif_wr_beat_valid),
      .disp_hif_wr_beat      (disp_hif_wr_beat),
      .hif_disp_wr_beat_ready(hif_disp_wr_beat_ready),
      .pay_b_valid           (pay_b_valid),
      .enc_aw_valid          (enc_aw_valid),
      .enc_aw_addr           (enc_aw_addr),
      .enc_aw_len            (enc_aw_len),
      .enc_aw_ready          (enc_aw_ready),
      .enc_w_valid           (enc_w_valid),
      .enc_w_data            (enc_w_data),
      .enc_w_strb            (enc_w_strb),
      .enc_w_ready           (enc_w_ready),
      .enc_w_skid            (enc_w_skid),
      .enc_b_valid           (enc_b_valid),
      .cpl_aw_valid          (cpl_aw_valid),
      .cpl_aw_addr           (cpl_aw_addr),
      .cpl_aw_ready          (cpl_aw_ready),
      .cpl_w_valid           (cpl_w_valid),
      .cpl_w_data            (cpl_w_data),
      .cpl_w_ready           (cpl_w_ready),
      .cpl_b_valid           (cpl_b_valid),
      .b_resp                (b_resp),
      .busy                  (axi_wr_busy),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready)
  );

  // completion round robin
  assign grant_enc_cpl = enc_cpl_valid && (prefer_enc_cpl_q || !seq_hif_cpl_valid);
  assign job_cpl_valid = seq_hif_cpl_valid || enc_cpl_valid;
  assign job_cpl = grant_enc_cpl ? enc_cpl : seq_hif_cpl;
  assign hif_seq_cpl_ready = job_cpl_ready && !grant_enc_cpl;
  assign enc_cpl_ready = job_cpl_ready && grant_enc_cpl;
  assign cpl_accept = seq_hif_cpl_valid && hif_seq_cpl_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_enc_cpl_q <= 1'b0;
    end else if (job_cpl_accept) begin
      prefer_enc_cpl_q <= !grant_enc_cpl;
    end
  end

  grl_hif_enc u_enc (
      .clk              (clk),
      .rst_n            (rst_n),
      .admit_valid      (enc_admit_valid),
      .admit_job        (enc_admit_job),
      .admit_room       (enc_admit_room),
      .abort_valid      (abort_valid),
      .abort_tag        (abort_tag),
      .abort_taken      (enc_abort_taken),
      .hif_enc_job_valid(hif_enc_job_valid),
      .hif_enc_job      (hif_enc_job),
      .enc_hif_job_ready(enc_hif_job_ready),
      .hif_enc_col_valid(hif_enc_col_valid),
      .hif_enc_col      (hif_enc_col),
      .enc_hif_out_valid(enc_hif_out_valid),
      .enc_hif_out      (enc_hif_out),
      .hif_enc_out_ready(hif_enc_out_ready),
      .ar_valid         (enc_ar_valid),
      .ar_addr          (enc_ar_addr),
      .ar_len           (enc_ar_len),
      .ar_ready         (enc_ar_ready),
      .r_valid          (enc_r_valid),
      .r_data           (m_axi_rdata),
      .r_resp           (m_axi_rresp),
      .r_last           (m_axi_rlast),
      .r_hold           (enc_r_hold),
      .aw_valid         (enc_aw_valid),
      .aw_addr          (enc_aw_addr),
      .aw_len           (enc_aw_len),
      .aw_ready         (enc_aw_ready),
      .w_valid          (enc_w_valid),
      .w_data           (enc_w_data),
      .w_strb           (enc_w_strb),
      .w_ready          (enc_w_ready),
      .w_skid           (enc_w_skid),
      .w_port_fire      (m_axi_wvalid && m_axi_wready),
      .b_valid          (enc_b_valid),
      .b_resp           (b_resp),
      .cpl_valid        (enc_cpl_valid),
      .cpl              (enc_cpl),
      .cpl_ready        (enc_cpl_ready),
      .busy             (enc_busy)
  );

  grl_hif_axi_rd u_axi_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .fetch_ar_id   (fetch_ar_id),
      .fetch_ar_addr (fetch_ar_addr),
      .fetch_ar_len  (fetch_ar_len),
      .fetch_ar_valid(fetch_ar_valid),
      .fetch_ar_ready(fetch_ar_ready),
      .fetch_r_ready (fetch_r_ready),
      .fetch_r_valid (fetch_r_valid),
      .enc_ar_addr   (enc_ar_addr),
      .enc_ar_len    (enc_ar_len),
      .enc_ar_valid  (enc_ar_valid),
      .enc_ar_ready  (enc_ar_ready),
      .enc_r_hold    (enc_r_hold),
      .enc_r_valid   (enc_r_valid),
      .busy          (axi_rd_busy),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready)
  );

  // fixed burst attributes
  assign m_axi_awsize = AXI_SIZE_W'($clog2(BEAT_BYTES));
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot = '0;
  assign m_axi_awqos = '0;
  assign m_axi_arsize = AXI_SIZE_W'($clog2(BEAT_BYTES));
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_arprot = '0;
  assign m_axi_arqos = '0;

  // code table ring indices
  assign hif_ct_sq_head = SQ_INDEX_W'(sq_head);
  assign hif_ct_sq_tail = SQ_INDEX_W'(sq_tail);

endmodule
