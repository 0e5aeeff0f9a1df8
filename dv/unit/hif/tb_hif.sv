module tb_hif;

  import grl_pkg::*;

  localparam int unsigned STREAMS = 1;
  localparam int unsigned PERIOD = 10;

  // register offsets, from the register map
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_INT_STATUS = 12'h00C;
  localparam logic [11:0] A_INT_ENABLE = 12'h010;
  localparam logic [11:0] A_SQ_BASE_LO = 12'h020;
  localparam logic [11:0] A_SQ_BASE_HI = 12'h024;
  localparam logic [11:0] A_SQ_SIZE = 12'h028;
  localparam logic [11:0] A_SQ_TAIL = 12'h02C;
  localparam logic [11:0] A_SQ_HEAD = 12'h030;
  localparam logic [11:0] A_CQ_BASE_LO = 12'h040;
  localparam logic [11:0] A_CQ_BASE_HI = 12'h044;
  localparam logic [11:0] A_CQ_SIZE = 12'h048;
  localparam logic [11:0] A_CQ_HEAD = 12'h04C;
  localparam logic [11:0] A_CQ_TAIL = 12'h050;
  localparam logic [11:0] A_ABORT = 12'h060;
  localparam logic [11:0] A_ABORT_IGNORED = 12'h064;
  localparam logic [11:0] A_NAND_TIMEOUT = 12'h090;
  localparam logic [11:0] A_NAND_FAULT = 12'h094;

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

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // host memory with error ranges
  logic [AXI_DATA_W-1:0] mem[longint unsigned];

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit is_write;
    logic [1:0] resp;
  } err_range_t;
  err_range_t err_ranges[$];

  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct = 70;
  int unsigned ar_ready_pct = 70;
  int unsigned r_valid_pct = 70;
  int unsigned b_valid_pct = 70;
  int unsigned lat_max = 20;

  function automatic logic [1:0] range_resp(longint unsigned addr, bit is_write);
    foreach (err_ranges[i]) begin
      if (err_ranges[i].is_write == is_write && addr >= err_ranges[i].lo
          && addr <= err_ranges[i].hi) begin
        return err_ranges[i].resp;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] mem_read(longint unsigned addr);
    if (mem.exists(addr >> 5)) return mem[addr>>5];
    return '0;
  endfunction

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned addr;
    int unsigned beats;
    longint unsigned due;
  } burst_t;

  burst_t rd_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  int unsigned r_beat = 0;
  int unsigned w_beat = 0;
  logic [1:0] w_err = AXI_RESP_OKAY;
  logic [AXI_DATA_W-1:0] w_buf[$];

  // observers of the write traffic
  typedef struct {
    longint unsigned addr;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
  } cq_write_t;
  cq_write_t cq_writes[$];
  int unsigned ar_count = 0;
  int unsigned aw_cpl_count = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      rd_q.delete();
      aw_q.delete();
      b_q.delete();
      w_buf.delete();
      r_beat = 0;
      w_beat = 0;
      w_err  = AXI_RESP_OKAY;
    end else begin
      burst_t burst;
      // read address
      if (arvalid && arready) begin
        burst.id = arid;
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        burst.due = cycle + rnd(1, lat_max);
        rd_q.push_back(burst);
        ar_count++;
        if (arid != AXI_ID_DESC_FETCH) fail($sformatf("read id %0d", arid));
      end
      arready <= chance(ar_ready_pct);

      // read data, in order
      if (rvalid && rready) begin
        r_beat++;
        if (rlast) begin
          void'(rd_q.pop_front());
          r_beat = 0;
        end
      end
      if ((!rvalid || rready) && rd_q.size() != 0 && rd_q[0].due <= cycle && chance(
              r_valid_pct
          )) begin
        longint unsigned addr;
        addr = rd_q[0].addr + 32 * r_beat;
        rvalid <= 1'b1;
        rid <= rd_q[0].id;
        rdata <= mem_read(addr);
        rresp <= range_resp(addr, 1'b0);
        rlast <= (r_beat == rd_q[0].beats - 1);
      end else if (rvalid && rready) begin
        rvalid <= 1'b0;
      end

      // write address
      if (awvalid && awready) begin
        burst.id = awid;
        burst.addr = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.due = 0;
        aw_q.push_back(burst);
        if (awid == AXI_ID_COMPLETION) aw_cpl_count++;
      end
      awready <= chance(aw_ready_pct);

      // write data, taken only for an accepted address
      if (wvalid && wready) begin
        longint unsigned addr;
        logic [1:0] resp;
        if (aw_q.size() == 0) fail("write data without address");
        addr = aw_q[0].addr + 32 * w_beat;
        resp = range_resp(addr, 1'b1);
        if (resp != AXI_RESP_OKAY && w_err == AXI_RESP_OKAY) w_err = resp;
        w_buf.push_back(wdata);
        if (wstrb != '1) fail("partial write strobes");
        if (wlast != (w_beat == aw_q[0].beats - 1)) fail("wlast misplaced");
        w_beat++;
        if (wlast) begin
          burst = aw_q.pop_front();
          if (w_err == AXI_RESP_OKAY) begin
            foreach (w_buf[i]) mem[(burst.addr>>5)+i] = w_buf[i];
          end
          if (burst.id == AXI_ID_COMPLETION) begin
            cq_write_t entry;
            entry.addr = burst.addr;
            entry.data = w_buf[0];
            entry.resp = w_err;
            cq_writes.push_back(entry);
          end
          burst.due   = cycle + rnd(1, lat_max);
          burst.beats = w_err;
          b_q.push_back(burst);
          w_buf.delete();
          w_beat = 0;
          w_err  = AXI_RESP_OKAY;
        end
      end
      wready <= (aw_q.size() != 0) && chance(w_ready_pct);

      // write responses, in order
      if (bvalid && bready) begin
        void'(b_q.pop_front());
      end
      if (!bvalid || bready) begin
        if (b_q.size() != 0 && b_q[0].due <= cycle && chance(b_valid_pct)) begin
          bvalid <= 1'b1;
          bid <= b_q[0].id;
          bresp <= 2'(b_q[0].beats);
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

  // code table stand-in
  code_rec_t rec_tab[2][8];
  logic bank_of_idx[4096];
  int unsigned ct_delay = 0;
  int unsigned ct_starts[2];
  int unsigned ct_ends[2];
  logic [APB_DATA_W-1:0] ct_last_wdata;
  logic [APB_ADDR_W-1:0] ct_last_waddr;

  assign ct_hif_active_bank = bank_of_idx[hif_ct_sq_head[11:0]];

  // the code table answers a lookup one cycle after its reference
  always @(posedge clk) begin
    ct_hif_rec <= rec_tab[hif_ct_rec_ref.bank][hif_ct_rec_ref.code];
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
        if (ct_delay == 0) ct_delay = rnd(1, 4);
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

  // model of the firmware-visible behavior
  typedef struct {
    desc_t desc;
    logic bank;
    status_e status;
    bit pass;
  } sub_t;

  longint unsigned sq_base;
  longint unsigned cq_base;
  int unsigned sq_order;
  int unsigned cq_order;
  int unsigned sq_tail_m;
  int unsigned cq_head_m;
  bit cq_phase_m;
  bit fw_busy[TAGS];
  int unsigned cookie_next = 32'h1000;

  seq_job_t exp_jobs[$];
  cpl_t exp_fail_cpl[$];
  cpl_t exp_seq_cpl[$];
  desc_t desc_of_tag[TAGS];
  logic bank_of_tag[TAGS];
  int unsigned completions_seen = 0;
  int unsigned fail_seen = 0;
  int unsigned seq_cpl_seen = 0;

  function automatic status_e model_check(desc_t desc, logic bank, output bit pass);
    pass = 1'b0;
    if (fw_busy[desc.tag]) return ST_TAG_IN_USE;
    if (desc.opcode == OP_ENCODE) begin
      if (desc.buf_addr[4:0] != 0) return ST_INVALID_DESC;
    end else if (desc.opcode != OP_READ || int'(desc.stream) >= STREAMS || desc.retries > 8
        || desc.budget == 0 || desc.buf_addr[4:0] != 0) begin
      return ST_INVALID_DESC;
    end
    if (!rec_tab[bank][desc.code].valid) return ST_BAD_CODE;
    pass = 1'b1;
    return ST_OK;
  endfunction

  function automatic seq_job_t model_job(desc_t desc, logic bank);
    seq_job_t  job;
    code_rec_t rec;
    rec = rec_tab[bank][desc.code];
    job.tag = desc.tag;
    job.code.bank = bank;
    job.code.code = desc.code;
    job.stream = desc.stream;
    job.page_type = desc.page_type;
    job.wl_group = desc.wl_group;
    job.flag_stop_default = desc.flag_stop_default;
    job.flag_start_soft = desc.flag_start_soft;
    job.flag_soft_wide = desc.flag_soft_wide;
    job.page_addr = desc.page_addr;
    job.retries = desc.retries;
    job.budget = desc.budget;
    job.soft_center = desc.soft_center;
    job.geom.z512 = rec.z512;
    job.geom.n_cols = rec.n_cols;
    job.geom.m_rows = rec.m_rows;
    job.geom.shorten = rec.shorten;
    return job;
  endfunction

  function automatic desc_t make_desc(int unsigned tag, longint unsigned buf_addr);
    desc_t desc;
    desc = '0;
    desc.opcode = OP_READ;
    desc.tag = TAG_W'(tag);
    desc.code = CT_CODE_W'(rnd(0, 3));
    desc.stream = 0;
    desc.page_type = PAGE_TYPE_W'($urandom);
    desc.wl_group = WL_GROUP_W'($urandom);
    desc.flag_stop_default = 1'($urandom);
    desc.flag_start_soft = 1'($urandom);
    desc.flag_soft_wide = 1'($urandom);
    desc.page_addr = $urandom;
    desc.retries = RETRY_W'(rnd(0, 8));
    desc.budget = BUDGET_W'(rnd(1, 31));
    desc.soft_center = VOFFSET_W'($urandom);
    desc.cookie = cookie_next;
    cookie_next++;
    desc.buf_addr = buf_addr;
    desc.reserved7_6 = {$urandom, $urandom};
    return desc;
  endfunction

  // place a descriptor at the model tail; the doorbell is rung separately
  function automatic void submit(desc_t desc, logic bank);
    bit pass;
    status_e status;
    cpl_t entry;
    status = model_check(desc, bank, pass);
    mem[(sq_base>>5)+sq_tail_m] = desc;
    bank_of_idx[sq_tail_m] = bank;
    if (pass) begin
      fw_busy[desc.tag] = 1'b1;
      desc_of_tag[desc.tag] = desc;
      bank_of_tag[desc.tag] = bank;
      exp_jobs.push_back(model_job(desc, bank));
    end else begin
      entry = '0;
      entry.tag = desc.tag;
      entry.status = status;
      entry.step = STEP_NONE;
      entry.cookie = desc.cookie;
      exp_fail_cpl.push_back(entry);
    end
    sq_tail_m = (sq_tail_m + 1) % (1 << sq_order);
  endfunction

  function automatic int unsigned sq_room(int unsigned head);
    return ((1 << sq_order) - 1) - ((sq_tail_m - head) & ((1 << sq_order) - 1));
  endfunction

  // sequencer stand-in
  typedef struct {
    logic [TAG_W-1:0] tag;
    longint unsigned due;
    bit aborted;
    int unsigned pay_state;
  } run_t;
  run_t running[$];
  bit seq_active[TAGS];
  bit seq_hold = 0;
  int unsigned job_ready_pct = 60;
  int unsigned cpl_delay_max = 200;
  int unsigned pay_pct = 50;
  int unsigned aborts_seen = 0;
  int unsigned abort_exp_q[$];
  int unsigned cpl_index = 0;
  bit cpl_driving = 0;
  logic [TAG_W-1:0] sync_tag;
  bit sync_armed = 0;
  bit sync_hit = 0;
  bit cpl_accept_now;
  logic [TAG_W-1:0] cpl_accept_tag;
  int unsigned abort_expect = 0;
  logic [TAG_W-1:0] abort_expect_tag;
  int unsigned abort_ignored_m = 0;
  int unsigned abort_same_cycle = 0;
  bit held[TAGS];

  typedef struct {
    logic [TAG_W-1:0] tag;
    int unsigned beats;
    longint unsigned addr;
    bit err;
    int unsigned serial;
  } pay_t;
  pay_t pay_cmd_q[$];
  pay_t pay_done_q[$];
  bit pay_finished[TAGS];
  int unsigned pay_serial = 0;

  function automatic bit pay_error(longint unsigned addr, int unsigned beats);
    for (int unsigned i = 0; i < beats; i++) begin
      if (range_resp(addr + 32 * i, 1'b1) != AXI_RESP_OKAY) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] pay_data(int unsigned serial, int unsigned beat);
    return {8{serial[15:0], beat[15:0]}};
  endfunction

  assign cpl_accept_now = seq_hif_cpl_valid && hif_seq_cpl_ready;
  assign cpl_accept_tag = seq_hif_cpl.tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_hif_job_ready <= 1'b0;
      seq_hif_cpl_valid <= 1'b0;
      running.delete();
      cpl_driving = 0;
      foreach (seq_active[i]) seq_active[i] = 0;
      abort_expect = 0;
      abort_ignored_m = 0;
    end else begin
      // abort rule, decided in the cycle the abort write completes
      if (hif_seq_abort_valid) begin
        if (abort_expect == 0 || hif_seq_abort_tag != abort_expect_tag) begin
          fail($sformatf("unexpected abort event for tag %0d", hif_seq_abort_tag));
        end
        abort_expect = 0;
      end else if (abort_expect != 0) begin
        abort_expect--;
        if (abort_expect == 0) fail("abort event missing");
      end
      if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == A_ABORT
          && !apb_pslverr) begin
        logic [TAG_W-1:0] tag;
        tag = apb_pwdata[TAG_W-1:0];
        if (seq_active[tag] && !(cpl_accept_now && cpl_accept_tag == tag)) begin
          abort_expect = 3;
          abort_expect_tag = tag;
        end else if (hif_seq_job_valid && hif_seq_job.tag == tag) begin
          // still offered to the sequencer: forwarded once the sequencer takes the job
          abort_expect = 100000;
          abort_expect_tag = tag;
        end else begin
          abort_ignored_m++;
          if (cpl_accept_now && cpl_accept_tag == tag) abort_same_cycle++;
        end
      end

      // jobs
      if (hif_seq_job_valid && seq_hif_job_ready) begin
        run_t entry;
        if (exp_jobs.size() == 0) begin
          fail("unexpected job");
        end else begin
          seq_job_t job;
          job = exp_jobs.pop_front();
          if (job != hif_seq_job) begin
            fail($sformatf("job mismatch tag %0d: got %h exp %h", hif_seq_job.tag, hif_seq_job, job
                 ));
          end
        end
        if (seq_active[hif_seq_job.tag]) fail("job for an active tag");
        seq_active[hif_seq_job.tag] = 1;
        entry.tag = hif_seq_job.tag;
        entry.due = cycle + rnd(2, cpl_delay_max);
        entry.aborted = 0;
        entry.pay_state = chance(pay_pct) ? 1 : 0;
        running.push_back(entry);
      end
      seq_hif_job_ready <= chance(job_ready_pct);

      // aborts forwarded by the host interface
      if (hif_seq_abort_valid) begin
        bit found;
        found = 0;
        aborts_seen++;
        foreach (running[i]) begin
          if (running[i].tag == hif_seq_abort_tag && !(cpl_driving && cpl_index == i)) begin
            running[i].aborted = 1;
            found = 1;
          end
        end
        if (!found && !(cpl_driving && running[cpl_index].tag == hif_seq_abort_tag)) begin
          fail($sformatf("abort for tag %0d not at the sequencer", hif_seq_abort_tag));
        end
      end

      // completions
      if (cpl_accept_now) begin
        cpl_t entry;
        run_t done;
        done = running[cpl_index];
        running.delete(cpl_index);
        seq_active[done.tag] = 0;
        cpl_driving = 0;
        entry = '0;
        entry.tag = seq_hif_cpl.tag;
        entry.status = seq_hif_cpl.status;
        entry.step = seq_hif_cpl.step;
        entry.iterations = seq_hif_cpl.iterations;
        entry.senses = seq_hif_cpl.senses;
        entry.corrected = seq_hif_cpl.corrected;
        entry.initial_weight = seq_hif_cpl.initial_weight;
        entry.final_weight = seq_hif_cpl.final_weight;
        entry.best_offset = seq_hif_cpl.best_offset;
        entry.cookie = desc_of_tag[seq_hif_cpl.tag].cookie;
        exp_seq_cpl.push_back(entry);
        seq_hif_cpl_valid <= 1'b0;
      end
      if (!cpl_driving && !cpl_accept_now && !seq_hold) begin
        int unsigned picks[$];
        picks.delete();
        foreach (running[i]) begin
          if (((running[i].due <= cycle && !held[running[i].tag]) || running[i].aborted)
              && (running[i].pay_state == 0 || running[i].pay_state == 3)) begin
            picks.push_back(i);
          end
        end
        if (sync_armed) begin
          picks.delete();
          if (apb_psel && apb_penable && !apb_pready && apb_pwrite && apb_paddr == A_ABORT) begin
            foreach (running[i]) if (running[i].tag == sync_tag) picks.push_back(i);
            sync_armed = 0;
            sync_hit   = 1;
          end
        end
        if (picks.size() != 0) begin
          cpl_req_t req;
          cpl_index = picks[rnd(0, picks.size()-1)];
          req.tag = running[cpl_index].tag;
          req.status = running[cpl_index].aborted ? ST_ABORTED : status_e'(rnd(0, 6));
          req.step = STEP_W'($urandom);
          req.iterations = ITER_W'($urandom);
          req.senses = 8'($urandom);
          req.corrected = CORRECTED_W'($urandom);
          req.initial_weight = 16'($urandom);
          req.final_weight = 16'($urandom);
          req.best_offset = VOFFSET_W'($urandom);
          seq_hif_cpl <= req;
          seq_hif_cpl_valid <= 1'b1;
          cpl_driving = 1;
        end
      end

      // payload requests of running jobs
      foreach (running[i]) begin
        if (running[i].pay_state == 1) begin
          pay_t cmd;
          cmd.tag = running[i].tag;
          cmd.beats = chance(20) ? rnd(1, 160) : rnd(1, 24);
          cmd.addr = desc_of_tag[cmd.tag].buf_addr;
          cmd.err = pay_error(cmd.addr, cmd.beats);
          cmd.serial = pay_serial++;
          pay_cmd_q.push_back(cmd);
          pay_finished[cmd.tag] = 0;
          running[i].pay_state  = 2;
        end else if (running[i].pay_state == 2 && pay_finished[running[i].tag]) begin
          running[i].pay_state = 3;
        end
      end
    end
  end

  // payload stand-in
  int unsigned pay_beat_index = 0;
  int unsigned pay_cmds_sent = 0;
  int unsigned beat_valid_pct = 80;
  int unsigned wr_done_seen = 0;
  int unsigned wr_err_seen = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_hif_wr_cmd_valid  <= 1'b0;
      disp_hif_wr_beat_valid <= 1'b0;
      pay_cmd_q.delete();
      pay_done_q.delete();
      pay_beat_index = 0;
      pay_cmds_sent  = 0;
    end else begin
      if (disp_hif_wr_cmd_valid && hif_disp_wr_cmd_ready) begin
        disp_hif_wr_cmd_valid <= 1'b0;
        pay_cmds_sent++;
      end
      if (disp_hif_wr_beat_valid && hif_disp_wr_beat_ready) begin
        pay_beat_index++;
        disp_hif_wr_beat_valid <= 1'b0;
        if (pay_beat_index == pay_cmd_q[0].beats) begin
          pay_done_q.push_back(pay_cmd_q.pop_front());
          pay_beat_index = 0;
          pay_cmds_sent--;
        end
      end
      if (pay_cmd_q.size() > pay_cmds_sent && !disp_hif_wr_cmd_valid && chance(50)) begin
        disp_hif_wr_cmd_valid <= 1'b1;
        disp_hif_wr_cmd.tag   <= pay_cmd_q[pay_cmds_sent].tag;
        disp_hif_wr_cmd.beats <= OUT_BEAT_W'(pay_cmd_q[pay_cmds_sent].beats);
      end
      if (pay_cmd_q.size() != 0) begin
        if ((!disp_hif_wr_beat_valid || hif_disp_wr_beat_ready) && chance(
                beat_valid_pct
            ) && pay_cmds_sent != 0 && pay_beat_index < pay_cmd_q[0].beats) begin
          disp_hif_wr_beat_valid <= 1'b1;
          disp_hif_wr_beat.data  <= pay_data(pay_cmd_q[0].serial, pay_beat_index);
          disp_hif_wr_beat.last  <= (pay_beat_index == pay_cmd_q[0].beats - 1);
        end
      end
      if (hif_wr_done_valid) begin
        pay_t cmd;
        wr_done_seen++;
        if (pay_done_q.size() == 0) begin
          fail("write done without a command");
        end else begin
          cmd = pay_done_q.pop_front();
          if (hif_wr_done.tag != cmd.tag || hif_wr_done.error != cmd.err) begin
            fail($sformatf(
                 "write done tag %0d err %0d, expected tag %0d err %0d",
                 hif_wr_done.tag,
                 hif_wr_done.error,
                 cmd.tag,
                 cmd.err
                 ));
          end
          if (cmd.err) wr_err_seen++;
          if (!cmd.err) begin
            for (int unsigned i = 0; i < cmd.beats; i++) begin
              if (mem_read(cmd.addr + 32 * i) != pay_data(cmd.serial, i)) begin
                fail($sformatf("payload beat %0d of tag %0d wrong", i, cmd.tag));
                break;
              end
            end
          end
          pay_finished[cmd.tag] = 1;
        end
      end
    end
  end

  // apb
  // one driver process does the bus protocol, the access task only posts requests to it
  bit apb_go = 0;
  bit apb_fin = 0;
  bit apb_now;
  bit apb_req_write;
  logic [11:0] apb_req_addr;
  logic [31:0] apb_req_data;
  logic [3:0] apb_req_strb;
  logic [31:0] apb_rsp_data;
  bit apb_rsp_err;

  initial begin
    forever begin
      int unsigned waits;
      wait (apb_go);
      if (!apb_now) @(negedge clk);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = apb_req_write;
      apb_paddr = apb_req_addr;
      apb_pwdata = apb_req_data;
      apb_pstrb = apb_req_write ? apb_req_strb : 4'h0;
      apb_pprot = 3'($urandom);
      @(negedge clk);
      apb_penable = 1'b1;
      waits = 0;
      while (!apb_pready) begin
        @(negedge clk);
        waits++;
        if (waits > 100) begin
          fail("apb hang");
          break;
        end
      end
      apb_rsp_data = apb_prdata;
      apb_rsp_err  = apb_pslverr;
      @(negedge clk);
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      apb_go = 0;
      apb_fin = 1;
    end
  end

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata_out, output bit err,
                            input bit now = 0);
    apb_req_write = write;
    apb_req_addr = addr;
    apb_req_data = data;
    apb_req_strb = strb;
    apb_now = now;
    apb_fin = 0;
    apb_go = 1;
    wait (apb_fin);
    rdata_out = apb_rsp_data;
    err = apb_rsp_err;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit exp_err = 0);
    logic [31:0] rd;
    bit err;
    apb_access(1, addr, data, 4'hF, rd, err);
    if (err != exp_err)
      fail($sformatf("write %h = %h: pslverr %0d, expected %0d", addr, data, err, exp_err));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, input bit exp_err = 0);
    bit err;
    apb_access(0, addr, 0, 4'h0, data, err);
    if (err != exp_err) fail($sformatf("read %h: pslverr %0d, expected %0d", addr, err, exp_err));
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] exp);
    logic [31:0] data;
    rd(addr, data);
    if (data != exp) fail($sformatf("read %h = %h, expected %h", addr, data, exp));
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  function automatic void check_entry(cpl_t entry);
    cpl_t exp;
    completions_seen++;
    if (entry.status inside {ST_INVALID_DESC, ST_BAD_CODE, ST_TAG_IN_USE}) begin
      fail_seen++;
      if (exp_fail_cpl.size() == 0) begin
        fail($sformatf("unexpected immediate completion %h", entry));
        return;
      end
      exp = exp_fail_cpl.pop_front();
    end else begin
      seq_cpl_seen++;
      if (exp_seq_cpl.size() == 0) begin
        fail($sformatf("unexpected completion %h", entry));
        return;
      end
      exp = exp_seq_cpl.pop_front();
      fw_busy[entry.tag] = 0;
    end
    exp.phase = cq_phase_m;
    if (entry != exp) fail($sformatf("completion %h, expected %h", entry, exp));
  endfunction

  task automatic ring_setup(int unsigned sq_n, int unsigned cq_n, longint unsigned sq_b,
                            longint unsigned cq_b);
    sq_order = sq_n;
    cq_order = cq_n;
    sq_base = sq_b;
    cq_base = cq_b;
    sq_tail_m = 0;
    cq_head_m = 0;
    cq_phase_m = 1;
    // stale entries from an earlier run must not look valid
    for (int unsigned i = 0; i < (1 << cq_n); i++) mem[(cq_b>>5)+i] = '0;
    wr(A_SQ_BASE_LO, sq_b[31:0]);
    wr(A_SQ_BASE_HI, sq_b[63:32]);
    wr(A_SQ_SIZE, sq_n);
    wr(A_CQ_BASE_LO, cq_b[31:0]);
    wr(A_CQ_BASE_HI, cq_b[63:32]);
    wr(A_CQ_SIZE, cq_n);
    rd_check(A_CQ_TAIL, 32'h0001_0000);
  endtask

  task automatic ring_doorbell();
    wr(A_SQ_TAIL, sq_tail_m);
  endtask

  function automatic void set_records();
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned c = 0; c < 8; c++) begin
        code_rec_t rec;
        rec = code_rec_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
        rec.valid = (c != 5) && !(b == 1 && c == 6);
        rec_tab[b][c] = rec;
      end
    end
  endfunction

  grl_hif_bind u_hif_bind ();
  grl_common_bind u_common_bind ();

  `include "tb_hif_cases.svh"

endmodule
