module grl_hif_regs_tb;
  import grl_pkg::*;
  import grl_hif_pkg::*;

  localparam int unsigned BUILDS = 2;
  localparam int unsigned ACCESSES = 6000;
  localparam logic [APB_ADDR_W-1:0] A_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] A_RETRY = 12'h100;
  localparam logic [APB_ADDR_W-1:0] A_LLR = 12'h200;
  localparam logic [APB_ADDR_W-1:0] A_LLR_WIDEST = 12'h300;
  localparam logic [APB_DATA_W-1:0] SOFT_MASK = 32'h1FFF_00FF;
  localparam logic [APB_DATA_W-1:0] LLR_MASK = 32'h1F1F_1F1F;
  localparam logic [APB_DATA_W-1:0] SOFT_WIDEST_RESET = 32'h1FFF_0000;

  typedef llr_table_t [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_GROUPS-1:0] llr_tables_t;
  typedef llr_table_widest_t [PAGE_TYPES-1:0][WL_GROUPS-1:0] llr_widest_tables_t;
  typedef page_cfg_t [PAGE_TYPES-1:0] page_cfgs_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // one bus per build, driven one after the other with the same request
  logic [BUILDS-1:0] apb_psel = '0;
  logic [BUILDS-1:0] apb_penable = '0;
  logic apb_pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic [APB_DATA_W-1:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [BUILDS-1:0][APB_DATA_W-1:0] apb_prdata;
  logic [BUILDS-1:0] apb_pready;
  logic [BUILDS-1:0] apb_pslverr;
  page_cfgs_t [BUILDS-1:0] page_cfg;
  llr_tables_t [BUILDS-1:0] llr;
  llr_widest_tables_t [BUILDS-1:0] llr_widest;

  for (genvar build = 0; build < BUILDS; build++) begin : g_build
    // verilator lint_off PINCONNECTEMPTY
    grl_hif_regs #(
        .STREAMS(build + 1)
    ) u_regs (
        .clk                (clk),
        .rst_n              (rst_n),
        .apb_psel           (apb_psel[build]),
        .apb_penable        (apb_penable[build]),
        .apb_pwrite         (apb_pwrite),
        .apb_paddr          (apb_paddr),
        .apb_pwdata         (apb_pwdata),
        .apb_pstrb          (apb_pstrb),
        .apb_prdata         (apb_prdata[build]),
        .apb_pready         (apb_pready[build]),
        .apb_pslverr        (apb_pslverr[build]),
        .hif_ct_reg_valid   (),
        .hif_ct_reg_write   (),
        .hif_ct_reg_addr    (),
        .hif_ct_reg_wdata   (),
        .ct_hif_reg_ready   (1'b1),
        .ct_hif_reg_rdata   ('0),
        .ct_hif_reg_error   (1'b0),
        .hif_stats_reg_valid(),
        .hif_stats_reg_write(),
        .hif_stats_reg_addr (),
        .hif_stats_reg_wdata(),
        .stats_hif_reg_ready(1'b1),
        .stats_hif_reg_rdata('0),
        .stats_hif_reg_error(1'b0),
        .status_busy        (1'b0),
        .status_jobs        ('0),
        .sq_head            ('0),
        .cq_tail            ('0),
        .cq_phase           (1'b0),
        .fetch_error_set    (1'b0),
        .cpl_error_set      (1'b0),
        .cpl_int_set        (1'b0),
        .abort_ignored_inc  (1'b0),
        .nand_fault         ('0),
        .nand_caught        ('0),
        .ctrl_enable        (),
        .fatal              (),
        .sq_base            (),
        .sq_mask            (),
        .sq_tail            (),
        .sq_clear           (),
        .cq_base            (),
        .cq_mask            (),
        .cq_head            (),
        .cq_clear           (),
        .abort_valid        (),
        .abort_tag          (),
        .nand_timeout       (),
        .nand_fault_clear   (),
        .hif_seq_page_cfg   (page_cfg[build]),
        .hif_comb_llr       (llr[build]),
        .hif_comb_llr_widest(llr_widest[build]),
        .irq                ()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  grl_hif_bind u_hif_bind ();

  int unsigned errors = 0;
  int unsigned accesses = 0;
  int unsigned refused_seen = 0;
  int unsigned llr_refused_seen = 0;
  int unsigned widest_writes = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
    if (errors > 20) begin
      $display("FAIL test-hif-regs: too many errors");
      $fatal(1);
    end
  endfunction

  // register model: the last accepted word of every table address, per build
  logic [APB_DATA_W-1:0] words[BUILDS][logic [APB_ADDR_W-1:0]];

  function automatic bit enterprise(int unsigned build);
    return build == 1;
  endfunction

  // mask of the fields an address holds, zero when unmapped
  function automatic logic [APB_DATA_W-1:0] field_mask(int unsigned build,
                                                       logic [APB_ADDR_W-1:0] addr);
    int unsigned page_offset;
    if (addr[1:0] != 0) return '0;
    if (addr >= A_RETRY && addr < A_LLR) begin
      page_offset = addr & 12'h3F;
      if (page_offset <= 4 * RETRY_MAX) return 32'hFF;
      if (page_offset == 12'h24) return SOFT_MASK;
      if (page_offset == 12'h28 && enterprise(build)) return SOFT_MASK;
      return '0;
    end
    if (addr >= A_LLR && addr < A_LLR_WIDEST) begin
      // wordline group in bits 4:3, mapped for group 0 only in the client build
      if (!enterprise(build) && addr[4:3] != 0) return '0;
      return LLR_MASK;
    end
    if (addr >= A_LLR_WIDEST && addr < 12'h400) begin
      return enterprise(build) ? LLR_MASK : '0;
    end
    return '0;
  endfunction

  function automatic bit llr_refused(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    if (addr < A_LLR || addr >= 12'h400) return 1'b0;
    for (int unsigned entry = 0; entry < 4; entry++) begin
      if (data[8*entry+:5] == 5'h10) return 1'b1;
    end
    return 1'b0;
  endfunction

  // apb driver of one build
  task automatic apb_access(
      input int unsigned build, input bit write, input logic [APB_ADDR_W-1:0] addr,
      input logic [APB_DATA_W-1:0] data, input logic [3:0] strb,
      output logic [APB_DATA_W-1:0] rdata, output bit error, output page_cfgs_t cfg_before,
      output page_cfgs_t cfg_at, output llr_tables_t llr_before, output llr_tables_t llr_at,
      output llr_widest_tables_t widest_before, output llr_widest_tables_t widest_at);
    int unsigned waits = 0;
    @(negedge clk);
    apb_psel[build] = 1'b1;
    apb_penable[build] = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data;
    apb_pstrb = write ? strb : 4'h0;
    @(negedge clk);
    apb_penable[build] = 1'b1;
    cfg_before = page_cfg[build];
    llr_before = llr[build];
    widest_before = llr_widest[build];
    @(negedge clk);
    while (!apb_pready[build]) begin
      cfg_before = page_cfg[build];
      llr_before = llr[build];
      widest_before = llr_widest[build];
      @(negedge clk);
      waits++;
      if (waits > 20) begin
        fail("apb hang");
        break;
      end
    end
    rdata = apb_prdata[build];
    error = apb_pslverr[build];
    cfg_at = page_cfg[build];
    llr_at = llr[build];
    widest_at = llr_widest[build];
    apb_psel[build] = 1'b0;
    apb_penable[build] = 1'b0;
  endtask

  // table outputs against the model
  function automatic void check_outputs(int unsigned build, page_cfgs_t cfg, llr_tables_t tables,
                                        llr_widest_tables_t widest, string when);
    logic [APB_ADDR_W-1:0] addr;
    for (int unsigned p = 0; p < PAGE_TYPES; p++) begin
      for (int unsigned k = 0; k <= RETRY_MAX; k++) begin
        addr = 12'(A_RETRY + 64 * p + 4 * k);
        if (words[build].exists(addr) && cfg[p].offsets[k] != words[build][addr][7:0]) begin
          fail($sformatf("build %0d %s: retry %0d %0d is %h", build, when, p, k, cfg[p].offsets[k]
               ));
        end
      end
      addr = 12'(A_RETRY + 64 * p + 12'h24);
      if (words[build].exists(
              addr
          ) && {cfg[p].wide_threshold, cfg[p].soft_step} !=
              {words[build][addr][28:16], words[build][addr][7:0]}) begin
        fail($sformatf("build %0d %s: soft cfg %0d", build, when, p));
      end
      addr = 12'(A_RETRY + 64 * p + 12'h28);
      if ({cfg[p].widest_threshold, cfg[p].widest_step}
            != {words[build][addr][28:16], words[build][addr][7:0]}) begin
        fail($sformatf(
             "build %0d %s: soft widest %0d is %h %h",
             build,
             when,
             p,
             cfg[p].widest_threshold,
             cfg[p].widest_step
             ));
      end
      for (int unsigned g = 0; g < WL_GROUPS; g++) begin
        for (int unsigned t = 0; t < LLR_SENSE_SETS; t++) begin
          for (int unsigned e = 0; e < REGIONS_NARROW; e++) begin
            // the client build shows the table of group 0 to every group
            addr = 12'(A_LLR + 64 * p + 32 * t + 8 * (enterprise(build) ? g : 0) + 4 * (e / 4));
            if (words[build].exists(
                    addr
                ) && tables[p][t][g][e] != words[build][addr][8*(e%4)+:5]) begin
              fail($sformatf("build %0d %s: llr %0d %0d %0d entry %0d", build, when, p, t, g, e));
            end
          end
        end
        for (int unsigned e = 0; e < REGIONS; e++) begin
          addr = 12'(A_LLR_WIDEST + 64 * p + 16 * g + 4 * (e / 4));
          if (!enterprise(build)) begin
            if (widest[p][g][e] != '0) fail($sformatf("client llr widest %0d %0d driven", p, g));
          end else if (words[build].exists(
                  addr
              ) && widest[p][g][e] != words[build][addr][8*(e%4)+:5]) begin
            fail($sformatf("build %0d %s: llr widest %0d %0d entry %0d", build, when, p, g, e));
          end
        end
      end
    end
  endfunction

  // the 15-sense settings reset, the other tables keep their contents
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned build = 0; build < BUILDS; build++) begin
      for (int unsigned p = 0; p < PAGE_TYPES; p++) begin
        words[build][12'(A_RETRY+64*p+12'h28)] = SOFT_WIDEST_RESET;
      end
    end
  endtask

  task automatic access (int unsigned build, bit write, logic [APB_ADDR_W-1:0] addr,
                         logic [APB_DATA_W-1:0] data, logic [3:0] strb);
    logic [APB_DATA_W-1:0] rdata;
    logic [APB_DATA_W-1:0] mask;
    logic [APB_DATA_W-1:0] expected;
    bit error;
    bit expect_error;
    bit changes;
    page_cfgs_t cfg_before;
    page_cfgs_t cfg_at;
    llr_tables_t llr_before;
    llr_tables_t llr_at;
    llr_widest_tables_t widest_before;
    llr_widest_tables_t widest_at;
    mask = field_mask(build, addr);
    expect_error = (mask == '0) || (write && (strb != 4'hF || llr_refused(addr, data)));
    changes = write && !expect_error;
    expected = (write || expect_error || !words[build].exists(addr)) ? '0 : words[build][addr];
    apb_access(build, write, addr, data, strb, rdata, error, cfg_before, cfg_at, llr_before, llr_at,
               widest_before, widest_at);
    accesses++;
    if (error) refused_seen++;
    if (error && mask != '0 && strb == 4'hF) llr_refused_seen++;
    if (error != expect_error) begin
      fail($sformatf(
           "build %0d %s %h data %h strb %h: error %0d, expected %0d",
           build,
           write ? "write" : "read",
           addr,
           data,
           strb,
           error,
           expect_error
           ));
    end
    if (!write && (expect_error || words[build].exists(addr)) && rdata != expected) begin
      fail($sformatf("build %0d read %h: %h, expected %h", build, addr, rdata, expected));
    end
    // the old value holds until the cycle pready rises, and the new one is out from that cycle
    check_outputs(build, cfg_before, llr_before, widest_before, "before pready");
    if (changes) begin
      words[build][addr] = data & mask;
      if (addr >= A_LLR_WIDEST || (addr & 12'h3F) == 12'h28) widest_writes++;
    end
    check_outputs(build, cfg_at, llr_at, widest_at, "at pready");
  endtask

  function automatic logic [APB_ADDR_W-1:0] random_addr();
    int unsigned kind = $urandom % 10;
    logic [APB_ADDR_W-1:0] addr;
    if (kind < 3) addr = 12'(A_RETRY + 64 * ($urandom % 4) + 4 * ($urandom % 16));
    else if (kind < 6) addr = 12'(A_LLR + 4 * ($urandom % 64));
    else if (kind < 9) addr = 12'(A_LLR_WIDEST + 4 * ($urandom % 64));
    else addr = 12'(A_RETRY + ($urandom % 12'h300));
    return addr;
  endfunction

  function automatic logic [APB_DATA_W-1:0] random_data();
    logic [APB_DATA_W-1:0] data = $urandom;
    // the refused value -16 in one entry now and then
    if ($urandom % 8 == 0) data[8*($urandom%4)+:5] = 5'h10;
    else if ($urandom % 2 == 0) data[4:0] = 5'($urandom % 31 + 17);
    return data;
  endfunction

  initial begin
    logic [APB_DATA_W-1:0] rdata;
    bit error;
    page_cfgs_t cfg_before;
    page_cfgs_t cfg_at;
    llr_tables_t llr_before;
    llr_tables_t llr_at;
    llr_widest_tables_t widest_before;
    llr_widest_tables_t widest_at;
    repeat (2) @(negedge clk);
    apply_reset();

    // id version of each build
    apb_access(0, 0, A_ID, '0, '0, rdata, error, cfg_before, cfg_at, llr_before, llr_at,
               widest_before, widest_at);
    if (error || rdata != 32'h4C44_0112) fail($sformatf("client id %h", rdata));
    apb_access(1, 0, A_ID, '0, '0, rdata, error, cfg_before, cfg_at, llr_before, llr_at,
               widest_before, widest_at);
    if (error || rdata != 32'h4C44_0225) fail($sformatf("enterprise id %h", rdata));

    // soft widest after reset, then every table word written once
    for (int unsigned build = 0; build < BUILDS; build++) begin
      for (int unsigned p = 0; p < PAGE_TYPES; p++) begin
        access (build, 0, 12'(A_RETRY + 64 * p + 12'h28), '0, '0);
      end
      for (int unsigned addr = A_RETRY; addr < 12'h400; addr += 4) begin
        logic [APB_DATA_W-1:0] data;
        data = $urandom & ~32'h1010_1010;
        access (build, 1, 12'(addr), data, 4'hF);
      end
    end

    // random traffic, with a reset part way
    for (int unsigned i = 0; i < ACCESSES; i++) begin
      logic [APB_ADDR_W-1:0] addr;
      logic [APB_DATA_W-1:0] data;
      logic [3:0] strb;
      bit write;
      addr  = random_addr();
      data  = random_data();
      strb  = ($urandom % 10 == 0) ? 4'($urandom) : 4'hF;
      write = 1'($urandom);
      if (i == ACCESSES / 2) apply_reset();
      access (i % BUILDS, write, addr, data, strb);
      if (write && $urandom % 3 == 0) access (i % BUILDS, 0, addr, '0, '0);
    end

    $display("%0d accesses, %0d refused (%0d by value), %0d 15-sense table writes", accesses,
             refused_seen, llr_refused_seen, widest_writes);
    if (llr_refused_seen == 0 || widest_writes == 0) fail("coverage goal missed");
    if (errors != 0) begin
      $display("FAIL test-hif-regs: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS test-hif-regs");
    $finish(0);
  end

endmodule
