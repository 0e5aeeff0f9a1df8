module grl_hif_tb;

  import grl_pkg::*;

  localparam int unsigned STREAMS = 1;
  localparam int unsigned PERIOD = 10;

  // register offsets, from the register map
  localparam logic [APB_ADDR_W-1:0] A_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] A_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] A_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] A_INT_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] A_INT_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] A_SQ_BASE_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] A_SQ_BASE_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] A_SQ_SIZE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] A_SQ_TAIL = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] A_SQ_HEAD = 12'h030;
  localparam logic [APB_ADDR_W-1:0] A_CQ_BASE_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] A_CQ_BASE_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] A_CQ_SIZE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] A_CQ_HEAD = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] A_CQ_TAIL = 12'h050;
  localparam logic [APB_ADDR_W-1:0] A_ABORT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] A_ABORT_IGNORED = 12'h064;
  localparam logic [APB_ADDR_W-1:0] A_NAND_TIMEOUT = 12'h090;
  localparam logic [APB_ADDR_W-1:0] A_NAND_FAULT = 12'h094;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(PERIOD / 2) clk = !clk;

  // a falling edge at power-up, so every flop starts from its reset value
  initial #1 rst_n = 1'b0;

  // dut ports
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic [APB_DATA_W-1:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready = 1'b0;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready = 1'b0;
  logic [AXI_ID_W-1:0] bid = '0;
  logic [1:0] bresp = '0;
  logic bvalid = 1'b0;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready = 1'b0;
  logic [AXI_ID_W-1:0] rid = '0;
  logic [AXI_DATA_W-1:0] rdata = '0;
  logic [1:0] rresp = '0;
  logic rlast = 1'b0;
  logic rvalid = 1'b0;
  logic rready;
  logic irq;
  logic [NAND_TIMEOUT_W-1:0] hif_comb_timeout;
  logic hif_comb_fault_clear;
  logic seq_hif_fault = 1'b0;
  logic seq_hif_caught = 1'b0;

  logic hif_seq_job_valid;
  seq_job_t hif_seq_job;
  logic seq_hif_job_ready = 1'b0;
  logic hif_seq_abort_valid;
  logic [TAG_W-1:0] hif_seq_abort_tag;
  logic seq_hif_cpl_valid = 1'b0;
  cpl_req_t seq_hif_cpl = '0;
  logic hif_seq_cpl_ready;
  page_cfg_t [PAGE_TYPES-1:0] hif_seq_page_cfg;
  llr_table_t [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_GROUPS-1:0] hif_comb_llr;
  llr_table_widest_t [PAGE_TYPES-1:0][WL_GROUPS-1:0] hif_comb_llr_widest;

  logic disp_hif_wr_cmd_valid = 1'b0;
  wr_cmd_t disp_hif_wr_cmd = '0;
  logic hif_disp_wr_cmd_ready;
  logic disp_hif_wr_beat_valid = 1'b0;
  wr_beat_t disp_hif_wr_beat = '0;
  logic hif_disp_wr_beat_ready;
  logic hif_wr_done_valid;
  wr_done_t hif_wr_done;

  // no encode job is admitted here, so the encoder side stays idle
  logic hif_enc_job_valid;
  enc_job_t hif_enc_job;
  logic enc_hif_job_ready = 1'b0;
  logic hif_enc_col_valid;
  enc_col_t hif_enc_col;
  logic enc_hif_col_ready = 1'b1;
  logic enc_hif_out_valid = 1'b0;
  enc_out_t enc_hif_out = '0;
  logic hif_enc_out_ready;

  logic hif_ct_reg_valid;
  logic hif_ct_reg_write;
  logic [APB_ADDR_W-1:0] hif_ct_reg_addr;
  logic [APB_DATA_W-1:0] hif_ct_reg_wdata;
  logic ct_hif_reg_ready = 1'b0;
  logic [APB_DATA_W-1:0] ct_hif_reg_rdata = '0;
  logic ct_hif_reg_error = 1'b0;
  logic hif_stats_reg_valid;
  logic hif_stats_reg_write;
  logic [APB_ADDR_W-1:0] hif_stats_reg_addr;
  logic [APB_DATA_W-1:0] hif_stats_reg_wdata;
  logic stats_hif_reg_ready = 1'b0;
  logic [APB_DATA_W-1:0] stats_hif_reg_rdata = '0;
  logic stats_hif_reg_error = 1'b0;
  logic [15:0] hif_ct_sq_head;
  logic [15:0] hif_ct_sq_tail;
  logic ct_hif_active_bank;
  code_ref_t hif_ct_rec_ref;
  code_rec_t ct_hif_rec;
  logic hif_ct_job_start_valid;
  logic hif_ct_job_start_bank;
  logic hif_ct_job_end_valid;
  logic hif_ct_job_end_bank;

  grl_hif #(
      .ENTERPRISE(1'b0)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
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
      .m_axi_awid            (awid),
      .m_axi_awaddr          (awaddr),
      .m_axi_awlen           (awlen),
      .m_axi_awsize          (awsize),
      .m_axi_awburst         (awburst),
      .m_axi_awlock          (awlock),
      .m_axi_awcache         (awcache),
      .m_axi_awprot          (awprot),
      .m_axi_awqos           (awqos),
      .m_axi_awvalid         (awvalid),
      .m_axi_awready         (awready),
      .m_axi_wdata           (wdata),
      .m_axi_wstrb           (wstrb),
      .m_axi_wlast           (wlast),
      .m_axi_wvalid          (wvalid),
      .m_axi_wready          (wready),
      .m_axi_bid             (bid),
      .m_axi_bresp           (bresp),
      .m_axi_bvalid          (bvalid),
      .m_axi_bready          (bready),
      .m_axi_arid            (arid),
      .m_axi_araddr          (araddr),
      .m_axi_arlen           (arlen),
      .m_axi_arsize          (arsize),
      .m_axi_arburst         (arburst),
      .m_axi_arlock          (arlock),
      .m_axi_arcache         (arcache),
      .m_axi_arprot          (arprot),
      .m_axi_arqos           (arqos),
      .m_axi_arvalid         (arvalid),
      .m_axi_arready         (arready),
      .m_axi_rid             (rid),
      .m_axi_rdata           (rdata),
      .m_axi_rresp           (rresp),
      .m_axi_rlast           (rlast),
      .m_axi_rvalid          (rvalid),
      .m_axi_rready          (rready),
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

  // shared state
  int errors = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;


  function automatic void fail(string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
    if (errors > 20) begin
      $display("FAIL test-hif: too many errors");
      $fatal(1);
    end
  endfunction

  function automatic int unsigned random_range(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  `include "grl_hif_tb_host.svh"

  // code table stand-in
  code_rec_t record_table[2][8];
  logic bank_of_index[4096];
  int unsigned ct_delay = 0;
  int unsigned ct_starts[2];
  int unsigned ct_ends[2];
  logic [APB_DATA_W-1:0] ct_last_wdata;
  logic [APB_ADDR_W-1:0] ct_last_waddr;

  assign ct_hif_active_bank = bank_of_index[hif_ct_sq_head[11:0]];

  // the code table answers a lookup one cycle after its reference
  always @(posedge clk) begin
    ct_hif_rec <= record_table[hif_ct_rec_ref.bank][hif_ct_rec_ref.code];
  end

  // statistics window stand-in: reads answer with their address, writes and 0x7f0 are refused
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_hif_reg_ready <= 1'b0;
    end else begin
      stats_hif_reg_ready <= hif_stats_reg_valid && !stats_hif_reg_ready;
      stats_hif_reg_rdata <= 32'h5A00_0000 | 32'(hif_stats_reg_addr);
      stats_hif_reg_error <= hif_stats_reg_write || hif_stats_reg_addr == 12'h7F0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_hif_reg_ready <= 1'b0;
      ct_delay  = 0;
      ct_starts = '{0, 0};
      ct_ends   = '{0, 0};
    end else begin
      ct_hif_reg_ready <= 1'b0;
      if (hif_ct_reg_valid && !ct_hif_reg_ready) begin
        if (ct_delay == 0) ct_delay = random_range(1, 4);
        ct_delay--;
        if (ct_delay == 0) begin
          ct_hif_reg_ready <= 1'b1;
          ct_hif_reg_rdata <= 32'hC700_0000 | 32'(hif_ct_reg_addr);
          ct_hif_reg_error <= hif_ct_reg_write && hif_ct_reg_wdata[31];
          if (hif_ct_reg_write) begin
            ct_last_wdata <= hif_ct_reg_wdata;
            ct_last_waddr <= hif_ct_reg_addr;
          end
        end
      end
      if (hif_ct_job_start_valid) ct_starts[hif_ct_job_start_bank]++;
      if (hif_ct_job_end_valid) ct_ends[hif_ct_job_end_bank]++;
    end
  end

  `include "grl_hif_tb_model.svh"

  `include "grl_hif_tb_seq.svh"

  `include "grl_hif_tb_drive.svh"

grl_hif_bind u_hif_bind ();
  grl_common_bind u_common_bind ();

  `include "grl_hif_tb_cases.svh"

endmodule
