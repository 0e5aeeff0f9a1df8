module grl_top
  import grl_pkg::*;
#(
    parameter bit ENTERPRISE = 1'b0,
    localparam int unsigned STREAMS = ENTERPRISE ? 2 : 1,
    localparam int unsigned NAND_REQ_W = ENTERPRISE ? NAND_PORT_REQ_WIDE_W : NAND_PORT_REQ_W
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

    // nand channel streams
    output logic       [STREAMS-1:0]                 nand_req_valid,
    input  logic       [STREAMS-1:0]                 nand_req_ready,
    output logic       [STREAMS-1:0][NAND_REQ_W-1:0] nand_req,
    input  logic       [STREAMS-1:0]                 nand_data_valid,
    output logic       [STREAMS-1:0]                 nand_data_ready,
    input  nand_data_t [STREAMS-1:0]                 nand_data,

    output logic irq
);

  // the combiner builds a column from two nand beats and the dispatcher cuts it into two bus words
  if ((2 * NAND_BEAT_W != Z_MAX) || (2 * AXI_DATA_W != Z_MAX) || (2 * Z_HALF != Z_MAX)) begin : g_beat_check
    $error("grl_top needs a nand beat and a bus word of half a column");
  end

  logic rst_sync_n;

  // host interface to sequencer
  logic hif_seq_job_valid;
  seq_job_t hif_seq_job;
  logic seq_hif_job_ready;
  logic hif_seq_abort_valid;
  logic [TAG_W-1:0] hif_seq_abort_tag;
  logic seq_hif_cpl_valid;
  cpl_req_t seq_hif_cpl;
  logic hif_seq_cpl_ready;
  page_cfg_t [PAGE_TYPES-1:0] hif_seq_page_cfg;
  llr_table_t [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_GROUPS-1:0] hif_comb_llr;
  llr_table_widest_t [PAGE_TYPES-1:0][WL_GROUPS-1:0] hif_comb_llr_widest;
  logic [NAND_TIMEOUT_W-1:0] hif_comb_timeout;
  logic [STREAMS-1:0] hif_comb_fault_clear;
  logic [STREAMS-1:0] comb_seq_fault;
  logic [STREAMS-1:0] comb_seq_cutting;
  logic [STREAMS-1:0] seq_hif_fault;
  logic [STREAMS-1:0] seq_hif_caught;

  // payload writes
  logic disp_hif_wr_cmd_valid;
  wr_cmd_t disp_hif_wr_cmd;
  logic hif_disp_wr_cmd_ready;
  logic disp_hif_wr_beat_valid;
  wr_beat_t disp_hif_wr_beat;
  logic hif_disp_wr_beat_ready;
  logic hif_wr_done_valid;
  wr_done_t hif_wr_done;

  // host interface to code table
  logic hif_ct_reg_valid;
  logic hif_ct_reg_write;
  logic [APB_ADDR_W-1:0] hif_ct_reg_addr;
  logic [APB_DATA_W-1:0] hif_ct_reg_wdata;
  logic ct_hif_reg_ready;
  logic [APB_DATA_W-1:0] ct_hif_reg_rdata;
  logic ct_hif_reg_error;
  logic hif_stats_reg_valid;
  logic hif_stats_reg_write;
  logic [APB_ADDR_W-1:0] hif_stats_reg_addr;
  logic [APB_DATA_W-1:0] hif_stats_reg_wdata;
  logic stats_hif_reg_ready;
  logic [APB_DATA_W-1:0] stats_hif_reg_rdata;
  logic stats_hif_reg_error;
  logic [SQ_INDEX_W-1:0] hif_ct_sq_head;
  logic [SQ_INDEX_W-1:0] hif_ct_sq_tail;
  logic ct_hif_active_bank;
  code_ref_t hif_ct_rec_ref;
  code_rec_t ct_hif_rec;
  logic hif_ct_job_start_valid;
  logic hif_ct_job_start_bank;
  logic hif_ct_job_end_valid;
  logic hif_ct_job_end_bank;

  // code loads
  logic [CT_CLIENTS-1:0] client_ct_load_valid;
  ct_load_req_t [CT_CLIENTS-1:0] client_ct_load_req;
  logic [CT_CLIENTS-1:0] ct_client_load_ready;
  logic ct_client_beat_valid;
  ct_load_beat_t ct_client_beat;
  code_rec_t ct_client_rec;
  logic ct_client_inval_valid;
  logic ct_client_inval_bank;

  // sequencer and streams
  logic [STREAMS-1:0] seq_comb_sense_valid;
  sense_req_t [STREAMS-1:0] seq_comb_sense;
  logic [STREAMS-1:0] comb_seq_sense_ready;
  logic [STREAMS-1:0] comb_seq_done_valid;
  sense_done_t [STREAMS-1:0] comb_seq_done;
  logic [STREAMS-1:0] comb_disp_col_valid;
  comb_col_t [STREAMS-1:0] comb_disp_col;
  logic [STREAMS-1:0] disp_comb_col_ready;

  // dispatcher and sequencer
  logic disp_seq_decode_valid;
  decode_res_t disp_seq_decode;
  logic disp_seq_check_valid;
  check_res_t disp_seq_check;
  logic seq_disp_outbuf_valid;
  outbuf_cmd_t seq_disp_outbuf;
  logic disp_seq_outbuf_ready;
  logic seq_disp_abort_valid;
  logic [TAG_W-1:0] seq_disp_abort_tag;
  logic [TAGS-1:0] disp_seq_tag_busy;

  // hard decoder
  logic disp_hdec_load_valid;
  hdec_load_t disp_hdec_load;
  logic hdec_disp_load_ready;
  logic [HDEC_BANKS-1:0] hdec_disp_bank_free;
  logic hdec_disp_done_valid;
  hdec_done_t hdec_disp_done;
  logic disp_hdec_done_ready;
  logic disp_hdec_cmd_valid;
  hdec_cmd_t disp_hdec_cmd;
  logic hdec_disp_cmd_ready;
  logic hdec_disp_drain_valid;
  drain_col_t hdec_disp_drain;
  logic disp_hdec_drain_ready;
  logic hdec_iter_valid;
  hdec_iter_t hdec_iter;

  // checker
  logic disp_chk_col_valid;
  drain_col_t disp_chk_col;
  logic chk_disp_col_ready;
  logic chk_disp_verdict_valid;
  chk_verdict_t chk_disp_verdict;

  // encoder
  logic hif_enc_job_valid;
  enc_job_t hif_enc_job;
  logic enc_hif_job_ready;
  logic hif_enc_col_valid;
  enc_col_t hif_enc_col;
  logic enc_hif_col_ready;
  logic enc_hif_out_valid;
  enc_out_t enc_hif_out;
  logic hif_enc_out_ready;

  // soft decoder cores
  localparam int unsigned SDEC_CORES = 1 + ENTERPRISE;
  localparam int unsigned CT_CLIENT_SDEC_END = CT_CLIENT_SDEC + SDEC_CORES;

  logic [SDEC_CORES-1:0] disp_sdec_load_valid;
  sdec_load_t [SDEC_CORES-1:0] disp_sdec_load;
  logic [SDEC_CORES-1:0] sdec_disp_load_ready;
  logic [SDEC_CORES-1:0][SDEC_BANKS-1:0] sdec_disp_bank_free;
  logic [SDEC_CORES-1:0] sdec_disp_done_valid;
  sdec_done_t [SDEC_CORES-1:0] sdec_disp_done;
  logic [SDEC_CORES-1:0] disp_sdec_done_ready;
  logic [SDEC_CORES-1:0] disp_sdec_cmd_valid;
  sdec_cmd_t [SDEC_CORES-1:0] disp_sdec_cmd;
  logic [SDEC_CORES-1:0] sdec_disp_cmd_ready;
  logic [SDEC_CORES-1:0] sdec_disp_drain_valid;
  drain_col_t [SDEC_CORES-1:0] sdec_disp_drain;
  logic [SDEC_CORES-1:0] disp_sdec_drain_ready;
  logic [SDEC_CORES-1:0] sdec_stat_iter_valid;
  sdec_iter_t [SDEC_CORES-1:0] sdec_stat_iter;

  grl_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  grl_hif #(
      .ENTERPRISE(ENTERPRISE)
  ) u_hif (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pprot             (apb_pprot),
      .apb_prdata            (apb_prdata),
      .apb_pready            (apb_pready),
      .apb_pslverr           (apb_pslverr),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awlock          (m_axi_awlock),
      .m_axi_awcache         (m_axi_awcache),
      .m_axi_awprot          (m_axi_awprot),
      .m_axi_awqos           (m_axi_awqos),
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
      .m_axi_bready          (m_axi_bready),
      .m_axi_arid            (m_axi_arid),
      .m_axi_araddr          (m_axi_araddr),
      .m_axi_arlen           (m_axi_arlen),
      .m_axi_arsize          (m_axi_arsize),
      .m_axi_arburst         (m_axi_arburst),
      .m_axi_arlock          (m_axi_arlock),
      .m_axi_arcache         (m_axi_arcache),
      .m_axi_arprot          (m_axi_arprot),
      .m_axi_arqos           (m_axi_arqos),
      .m_axi_arvalid         (m_axi_arvalid),
      .m_axi_arready         (m_axi_arready),
      .m_axi_rid             (m_axi_rid),
      .m_axi_rdata           (m_axi_rdata),
      .m_axi_rresp           (m_axi_rresp),
      .m_axi_rlast           (m_axi_rlast),
      .m_axi_rvalid          (m_axi_rvalid),
      .m_axi_rready          (m_axi_rready),
      .irq                   (irq),
      .hif_seq_job_valid     (hif_seq_job_valid),
      .hif_seq_job           (hif_seq_job),
      .seq_hif_job_ready     (seq_hif_job_ready),
      .hif_seq_abort_valid   (hif_seq_abort_valid),
      .hif_seq_abort_tag     (hif_seq_abort_tag),
      .seq_hif_cpl_valid     (seq_hif_cpl_valid),
      .seq_hif_cpl           (seq_hif_cpl),
      .hif_seq_cpl_ready     (hif_seq_cpl_ready),
      .hif_seq_page_cfg      (hif_seq_page_cfg),
      .hif_comb_llr          (hif_comb_llr),
      .hif_comb_llr_widest   (hif_comb_llr_widest),
      .hif_comb_timeout      (hif_comb_timeout),
      .hif_comb_fault_clear  (hif_comb_fault_clear),
      .seq_hif_fault         (seq_hif_fault),
      .seq_hif_caught        (seq_hif_caught),
      .disp_hif_wr_cmd_valid (disp_hif_wr_cmd_valid),
      .disp_hif_wr_cmd       (disp_hif_wr_cmd),
      .hif_disp_wr_cmd_ready (hif_disp_wr_cmd_ready),
      .disp_hif_wr_beat_valid(disp_hif_wr_beat_valid),
      .disp_hif_wr_beat      (disp_hif_wr_beat),
      .hif_disp_wr_beat_ready(hif_disp_wr_beat_ready),
      .hif_wr_done_valid     (hif_wr_done_valid),
      .hif_wr_done           (hif_wr_done),
      .hif_enc_job_valid     (hif_enc_job_valid),
      .hif_enc_job           (hif_enc_job),
      .enc_hif_job_ready     (enc_hif_job_ready),
      .hif_enc_col_valid     (hif_enc_col_valid),
      .hif_enc_col           (hif_enc_col),
      .enc_hif_col_ready     (enc_hif_col_ready),
      .enc_hif_out_valid     (enc_hif_out_valid),
      .enc_hif_out           (enc_hif_out),
      .hif_enc_out_ready     (hif_enc_out_ready),
      .hif_ct_reg_valid      (hif_ct_reg_valid),
      .hif_ct_reg_write      (hif_ct_reg_write),
      .hif_ct_reg_addr       (hif_ct_reg_addr),
      .hif_ct_reg_wdata      (hif_ct_reg_wdata),
      .ct_hif_reg_ready      (ct_hif_reg_ready),
      .ct_hif_reg_rdata      (ct_hif_reg_rdata),
      .ct_hif_reg_error      (ct_hif_reg_error),
      .hif_stats_reg_valid   (hif_stats_reg_valid),
      .hif_stats_reg_write   (hif_stats_reg_write),
      .hif_stats_reg_addr    (hif_stats_reg_addr),
      .hif_stats_reg_wdata   (hif_stats_reg_wdata),
      .stats_hif_reg_ready   (stats_hif_reg_ready),
      .stats_hif_reg_rdata   (stats_hif_reg_rdata),
      .stats_hif_reg_error   (stats_hif_reg_error),
      .hif_ct_sq_head        (hif_ct_sq_head),
      .hif_ct_sq_tail        (hif_ct_sq_tail),
      .ct_hif_active_bank    (ct_hif_active_bank),
      .hif_ct_rec_ref        (hif_ct_rec_ref),
      .ct_hif_rec            (ct_hif_rec),
      .hif_ct_job_start_valid(hif_ct_job_start_valid),
      .hif_ct_job_start_bank (hif_ct_job_start_bank),
      .hif_ct_job_end_valid  (hif_ct_job_end_valid),
      .hif_ct_job_end_bank   (hif_ct_job_end_bank)
  );

  grl_code_table u_code_table (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .hif_ct_reg_valid      (hif_ct_reg_valid),
      .hif_ct_reg_write      (hif_ct_reg_write),
      .hif_ct_reg_addr       (hif_ct_reg_addr),
      .hif_ct_reg_wdata      (hif_ct_reg_wdata),
      .ct_hif_reg_ready      (ct_hif_reg_ready),
      .ct_hif_reg_rdata      (ct_hif_reg_rdata),
      .ct_hif_reg_error      (ct_hif_reg_error),
      .hif_ct_sq_head        (hif_ct_sq_head),
      .hif_ct_sq_tail        (hif_ct_sq_tail),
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
      .ct_client_inval_bank  (ct_client_inval_bank)
  );

  grl_seq #(
      .STREAMS(STREAMS)
  ) u_seq (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .hif_seq_job_valid    (hif_seq_job_valid),
      .hif_seq_job          (hif_seq_job),
      .seq_hif_job_ready    (seq_hif_job_ready),
      .hif_seq_abort_valid  (hif_seq_abort_valid),
      .hif_seq_abort_tag    (hif_seq_abort_tag),
      .seq_hif_cpl_valid    (seq_hif_cpl_valid),
      .seq_hif_cpl          (seq_hif_cpl),
      .hif_seq_cpl_ready    (hif_seq_cpl_ready),
      .hif_seq_page_cfg     (hif_seq_page_cfg),
      .seq_comb_sense_valid (seq_comb_sense_valid),
      .seq_comb_sense       (seq_comb_sense),
      .comb_seq_sense_ready (comb_seq_sense_ready),
      .comb_seq_done_valid  (comb_seq_done_valid),
      .comb_seq_done        (comb_seq_done),
      .comb_seq_fault       (comb_seq_fault),
      .comb_seq_cutting     (comb_seq_cutting),
      .seq_hif_fault        (seq_hif_fault),
      .seq_hif_caught       (seq_hif_caught),
      .disp_seq_decode_valid(disp_seq_decode_valid),
      .disp_seq_decode      (disp_seq_decode),
      .disp_seq_check_valid (disp_seq_check_valid),
      .disp_seq_check       (disp_seq_check),
      .seq_disp_outbuf_valid(seq_disp_outbuf_valid),
      .seq_disp_outbuf      (seq_disp_outbuf),
      .disp_seq_outbuf_ready(disp_seq_outbuf_ready),
      .seq_disp_abort_valid (seq_disp_abort_valid),
      .seq_disp_abort_tag   (seq_disp_abort_tag),
      .disp_seq_tag_busy    (disp_seq_tag_busy),
      .hif_wr_done_valid    (hif_wr_done_valid),
      .hif_wr_done          (hif_wr_done)
  );

  nand_req_t [STREAMS-1:0] comb_nand_req;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    // the client port has no high bits, which are always zero in that build
    // verilator lint_off UNUSEDSIGNAL
    nand_port_req_wide_t port_req;
    // verilator lint_on UNUSEDSIGNAL

    assign port_req = nand_req_to_port(comb_nand_req[stream]);
    if (ENTERPRISE) begin : g_request_wide
      assign nand_req[stream] = port_req;
    end else begin : g_request_narrow
      assign nand_req[stream] = port_req.base;
    end

    grl_comb #(
        .WIDEST(ENTERPRISE)
    ) u_comb (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .seq_comb_sense_valid(seq_comb_sense_valid[stream]),
        .seq_comb_sense      (seq_comb_sense[stream]),
        .comb_seq_sense_ready(comb_seq_sense_ready[stream]),
        .comb_seq_done_valid (comb_seq_done_valid[stream]),
        .comb_seq_done       (comb_seq_done[stream]),
        .hif_comb_llr        (hif_comb_llr),
        .hif_comb_llr_widest (hif_comb_llr_widest),
        .hif_comb_timeout    (hif_comb_timeout),
        .hif_comb_fault_clear(hif_comb_fault_clear[stream]),
        .comb_seq_fault      (comb_seq_fault[stream]),
        .comb_seq_cutting    (comb_seq_cutting[stream]),
        .nand_req_valid      (nand_req_valid[stream]),
        .nand_req_ready      (nand_req_ready[stream]),
        .nand_req            (comb_nand_req[stream]),
        .nand_data_valid     (nand_data_valid[stream]),
        .nand_data_ready     (nand_data_ready[stream]),
        .nand_data           (nand_data[stream]),
        .comb_disp_col_valid (comb_disp_col_valid[stream]),
        .comb_disp_col       (comb_disp_col[stream]),
        .disp_comb_col_ready (disp_comb_col_ready[stream])
    );
  end

  grl_disp #(
      .STREAMS(STREAMS),
      .CORES  (SDEC_CORES)
  ) u_disp (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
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
      .disp_seq_decode_valid (disp_seq_decode_valid),
      .disp_seq_decode       (disp_seq_decode),
      .disp_seq_check_valid  (disp_seq_check_valid),
      .disp_seq_check        (disp_seq_check),
      .seq_disp_outbuf_valid (seq_disp_outbuf_valid),
      .seq_disp_outbuf       (seq_disp_outbuf),
      .disp_seq_outbuf_ready (disp_seq_outbuf_ready),
      .seq_disp_abort_valid  (seq_disp_abort_valid),
      .seq_disp_abort_tag    (seq_disp_abort_tag),
      .disp_seq_tag_busy     (disp_seq_tag_busy),
      .disp_hif_wr_cmd_valid (disp_hif_wr_cmd_valid),
      .disp_hif_wr_cmd       (disp_hif_wr_cmd),
      .hif_disp_wr_cmd_ready (hif_disp_wr_cmd_ready),
      .disp_hif_wr_beat_valid(disp_hif_wr_beat_valid),
      .disp_hif_wr_beat      (disp_hif_wr_beat),
      .hif_disp_wr_beat_ready(hif_disp_wr_beat_ready),
      .hif_wr_done_valid     (hif_wr_done_valid),
      .hif_wr_done           (hif_wr_done)
  );

  grl_hdec u_hdec (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .disp_hdec_load_valid (disp_hdec_load_valid),
      .disp_hdec_load       (disp_hdec_load),
      .hdec_disp_load_ready (hdec_disp_load_ready),
      .hdec_disp_bank_free  (hdec_disp_bank_free),
      .hdec_disp_done_valid (hdec_disp_done_valid),
      .hdec_disp_done       (hdec_disp_done),
      .disp_hdec_done_ready (disp_hdec_done_ready),
      .disp_hdec_cmd_valid  (disp_hdec_cmd_valid),
      .disp_hdec_cmd        (disp_hdec_cmd),
      .hdec_disp_cmd_ready  (hdec_disp_cmd_ready),
      .hdec_disp_drain_valid(hdec_disp_drain_valid),
      .hdec_disp_drain      (hdec_disp_drain),
      .disp_hdec_drain_ready(disp_hdec_drain_ready),
      .hdec_iter_valid      (hdec_iter_valid),
      .hdec_iter            (hdec_iter),
      .hdec_ct_load_valid   (client_ct_load_valid[CT_CLIENT_HDEC]),
      .hdec_ct_load_req     (client_ct_load_req[CT_CLIENT_HDEC]),
      .ct_hdec_load_ready   (ct_client_load_ready[CT_CLIENT_HDEC]),
      .ct_hdec_beat_valid   (ct_client_beat_valid),
      .ct_hdec_beat         (ct_client_beat),
      .ct_hdec_rec          (ct_client_rec),
      .ct_hdec_inval_valid  (ct_client_inval_valid),
      .ct_hdec_inval_bank   (ct_client_inval_bank)
  );

  grl_chk u_chk (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .disp_chk_col_valid    (disp_chk_col_valid),
      .disp_chk_col          (disp_chk_col),
      .chk_disp_col_ready    (chk_disp_col_ready),
      .chk_disp_verdict_valid(chk_disp_verdict_valid),
      .chk_disp_verdict      (chk_disp_verdict),
      .chk_ct_load_valid     (client_ct_load_valid[CT_CLIENT_CHK]),
      .chk_ct_load_req       (client_ct_load_req[CT_CLIENT_CHK]),
      .ct_chk_load_ready     (ct_client_load_ready[CT_CLIENT_CHK]),
      .ct_chk_beat_valid     (ct_client_beat_valid),
      .ct_chk_beat           (ct_client_beat),
      .ct_chk_rec            (ct_client_rec),
      .ct_chk_inval_valid    (ct_client_inval_valid),
      .ct_chk_inval_bank     (ct_client_inval_bank)
  );

  for (genvar core = 0; core < SDEC_CORES; core++) begin : g_sdec
    grl_sdec #(
        .CORE(core)
    ) u_sdec (
        .clk                  (clk),
        .rst_n                (rst_sync_n),
        .disp_sdec_load_valid (disp_sdec_load_valid[core]),
        .disp_sdec_load       (disp_sdec_load[core]),
        .sdec_disp_load_ready (sdec_disp_load_ready[core]),
        .sdec_disp_bank_free  (sdec_disp_bank_free[core]),
        .sdec_disp_done_valid (sdec_disp_done_valid[core]),
        .sdec_disp_done       (sdec_disp_done[core]),
        .disp_sdec_done_ready (disp_sdec_done_ready[core]),
        .disp_sdec_cmd_valid  (disp_sdec_cmd_valid[core]),
        .disp_sdec_cmd        (disp_sdec_cmd[core]),
        .sdec_disp_cmd_ready  (sdec_disp_cmd_ready[core]),
        .sdec_disp_drain_valid(sdec_disp_drain_valid[core]),
        .sdec_disp_drain      (sdec_disp_drain[core]),
        .disp_sdec_drain_ready(disp_sdec_drain_ready[core]),
        .sdec_iter_valid      (sdec_stat_iter_valid[core]),
        .sdec_iter            (sdec_stat_iter[core]),
        .sdec_ct_load_valid   (client_ct_load_valid[CT_CLIENT_SDEC+core]),
        .sdec_ct_load_req     (client_ct_load_req[CT_CLIENT_SDEC+core]),
        .ct_sdec_load_ready   (ct_client_load_ready[CT_CLIENT_SDEC+core]),
        .ct_sdec_beat_valid   (ct_client_beat_valid),
        .ct_sdec_beat         (ct_client_beat),
        .ct_sdec_rec          (ct_client_rec),
        .ct_sdec_inval_valid  (ct_client_inval_valid),
        .ct_sdec_inval_bank   (ct_client_inval_bank)
    );
  end

  grl_enc u_enc (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .hif_enc_job_valid (hif_enc_job_valid),
      .hif_enc_job       (hif_enc_job),
      .enc_hif_job_ready (enc_hif_job_ready),
      .hif_enc_col_valid (hif_enc_col_valid),
      .hif_enc_col       (hif_enc_col),
      .enc_hif_col_ready (enc_hif_col_ready),
      .enc_hif_out_valid (enc_hif_out_valid),
      .enc_hif_out       (enc_hif_out),
      .hif_enc_out_ready (hif_enc_out_ready),
      .enc_ct_load_valid (client_ct_load_valid[CT_CLIENT_ENC]),
      .enc_ct_load_req   (client_ct_load_req[CT_CLIENT_ENC]),
      .ct_enc_load_ready (ct_client_load_ready[CT_CLIENT_ENC]),
      .ct_enc_beat_valid (ct_client_beat_valid),
      .ct_enc_beat       (ct_client_beat),
      .ct_enc_rec        (ct_client_rec),
      .ct_enc_inval_valid(ct_client_inval_valid),
      .ct_enc_inval_bank (ct_client_inval_bank)
  );

  // statistics, fed from the events between the units
  grl_stats #(
      .STREAMS(STREAMS)
  ) u_stats (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .hif_stats_reg_valid    (hif_stats_reg_valid),
      .hif_stats_reg_write    (hif_stats_reg_write),
      .hif_stats_reg_addr     (hif_stats_reg_addr),
      .hif_stats_reg_wdata    (hif_stats_reg_wdata),
      .stats_hif_reg_ready    (stats_hif_reg_ready),
      .stats_hif_reg_rdata    (stats_hif_reg_rdata),
      .stats_hif_reg_error    (stats_hif_reg_error),
      .seq_stats_cpl_valid    (seq_hif_cpl_valid && hif_seq_cpl_ready),
      .seq_stats_cpl          (seq_hif_cpl),
      .disp_stats_decode_valid(disp_seq_decode_valid),
      .disp_stats_decode      (disp_seq_decode),
      .disp_stats_check_valid (disp_seq_check_valid),
      .disp_stats_check       (disp_seq_check),
      .seq_stats_sense_valid  (seq_comb_sense_valid & comb_seq_sense_ready),
      .seq_stats_sense        (seq_comb_sense),
      .comb_stats_done_valid  (comb_seq_done_valid),
      .comb_stats_done        (comb_seq_done)
  );

  // code-table clients of soft cores the build leaves out
  for (genvar client = CT_CLIENT_SDEC_END; client < CT_CLIENTS; client++) begin : g_ct_sdec_idle
    assign client_ct_load_valid[client] = 1'b0;
    assign client_ct_load_req[client]   = '0;
  end

endmodule
