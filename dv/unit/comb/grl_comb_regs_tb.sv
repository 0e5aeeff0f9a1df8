module grl_comb_regs_tb;
  import grl_pkg::*;
  import grl_hif_pkg::*;

  localparam int unsigned BUILDS = 2;
  localparam logic [APB_ADDR_W-1:0] LLR_BASE = 12'h200;
  localparam logic [APB_ADDR_W-1:0] RETRY_BASE = 12'h100;

  typedef llr_table_t [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_GROUPS-1:0] llr_tables_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic [APB_DATA_W-1:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [BUILDS-1:0][APB_DATA_W-1:0] apb_prdata;
  logic [BUILDS-1:0] apb_pready;
  logic [BUILDS-1:0] apb_pslverr;
  llr_tables_t [BUILDS-1:0] hif_comb_llr;

  // the client build (one stream) and the enterprise build (two) side by side on one bus
  for (genvar build = 0; build < BUILDS; build++) begin : g_build
    // verilator lint_off PINCONNECTEMPTY
    grl_hif_regs #(
        .STREAMS(build + 1)
    ) u_regs (
        .clk              (clk),
        .rst_n            (rst_n),
        .apb_psel         (apb_psel),
        .apb_penable      (apb_penable),
        .apb_pwrite       (apb_pwrite),
        .apb_paddr        (apb_paddr),
        .apb_pwdata       (apb_pwdata),
        .apb_pstrb        (apb_pstrb),
        .apb_prdata       (apb_prdata[build]),
        .apb_pready       (apb_pready[build]),
        .apb_pslverr      (apb_pslverr[build]),
        .hif_ct_reg_valid (),
        .hif_ct_reg_write (),
        .hif_ct_reg_addr  (),
        .hif_ct_reg_wdata (),
        .ct_hif_reg_ready (1'b1),
        .ct_hif_reg_rdata ('0),
        .ct_hif_reg_error (1'b0),
        .status_busy      (1'b0),
        .status_jobs      ('0),
        .sq_head          ('0),
        .cq_tail          ('0),
        .cq_phase         (1'b0),
        .fetch_error_set  (1'b0),
        .cpl_error_set    (1'b0),
        .cpl_int_set      (1'b0),
        .abort_ignored_inc(1'b0),
        .nand_fault       ('0),
        .nand_caught      ('0),
        .ctrl_enable      (),
        .fatal            (),
        .sq_base          (),
        .sq_mask          (),
        .sq_tail          (),
        .sq_clear         (),
        .cq_base          (),
        .cq_mask          (),
        .cq_head          (),
        .cq_clear         (),
        .abort_valid      (),
        .abort_tag        (),
        .nand_timeout     (),
        .nand_fault_clear (),
        .hif_seq_page_cfg (),
        .hif_comb_llr     (hif_comb_llr[build]),
        .irq              ()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  always #5 clk = ~clk;

  int unsigned errors = 0;
  int unsigned accesses = 0;
  int unsigned refused_seen = 0;

  // model tables and their register words, one per slot
  llr_tables_t tables;
  logic [APB_DATA_W-1:0] words[PAGE_TYPES][LLR_SENSE_SETS][WL_GROUPS][2];

  function automatic void fail(string message);
    $display("ERROR: %s", message);
    errors++;
  endfunction

  function automatic logic [APB_ADDR_W-1:0] llr_addr(int p, int t, int g, int w);
    return LLR_BASE + APB_ADDR_W'(64 * p + 32 * t + 8 * g + 4 * w);
  endfunction

  // one apb access on both builds, which answer in the same cycle
  task automatic apb(input bit write, input logic [APB_ADDR_W-1:0] addr,
                     input logic [APB_DATA_W-1:0] data, input logic [3:0] strobes,
                     output logic [BUILDS-1:0][APB_DATA_W-1:0] read_data,
                     output logic [BUILDS-1:0] error);
    int unsigned waited = 0;
    @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= addr;
    apb_pwdata <= data;
    apb_pstrb <= strobes;
    @(posedge clk);
    apb_penable <= 1'b1;
    forever begin
      @(negedge clk);
      if (apb_pready != '0) break;
      waited++;
      if (waited > 20) begin
        fail($sformatf("no pready for %h", addr));
        $fatal(1);
      end
    end
    if (apb_pready != '1) fail($sformatf("builds answered %h in different cycles", addr));
    read_data = apb_prdata;
    error = apb_pslverr;
    @(posedge clk);
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    accesses++;
  endtask

  task automatic expect_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                               input logic [APB_DATA_W-1:0] data, input logic [3:0] strobes,
                               input logic [BUILDS-1:0] expected_error,
                               input logic [BUILDS-1:0][APB_DATA_W-1:0] expected_data);
    logic [BUILDS-1:0][APB_DATA_W-1:0] read_data;
    logic [BUILDS-1:0] error;
    apb(write, addr, data, strobes, read_data, error);
    for (int build = 0; build < BUILDS; build++) begin
      if (error[build] != expected_error[build]) begin
        fail($sformatf(
             "build %0d %s %h: pslverr %0b, expected %0b",
             build,
             write ? "write" : "read",
             addr,
             error[build],
             expected_error[build]
             ));
      end
      if (!write && read_data[build] != expected_data[build]) begin
        fail($sformatf(
             "build %0d read %h: %h, expected %h",
             build,
             addr,
             read_data[build],
             expected_data[build]
             ));
      end
      if (error[build]) refused_seen++;
    end
  endtask

  task automatic load_slots(input string path);
    int fd;
    int scanned;
    int p;
    int t;
    int g;
    int value;
    int slots;
    string word;
    logic [APB_DATA_W-1:0] word0;
    logic [APB_DATA_W-1:0] word1;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      $fatal(1);
    end
    slots = 0;
    forever begin
      scanned = $fscanf(fd, "%s", word);
      if (scanned != 1 || word == "end") break;
      scanned = $fscanf(fd, "%d %d %d %h %h", p, t, g, word0, word1);
      words[p][t][g][0] = word0;
      words[p][t][g][1] = word1;
      for (int e = 0; e < REGIONS_NARROW; e++) begin
        scanned += $fscanf(fd, "%d", value);
        tables[p][t][g][e] = LLR_W'(value);
      end
      if (word != "slot" || scanned != 5 + REGIONS_NARROW) begin
        fail("regs vector file: bad slot line");
        $fatal(1);
      end
      slots++;
    end
    $fclose(fd);
    if (slots != PAGE_TYPES * LLR_SENSE_SETS * WL_GROUPS) begin
      fail($sformatf("regs vector file holds %0d slots", slots));
      $fatal(1);
    end
  endtask

  initial begin
    string vectors;
    logic [BUILDS-1:0][APB_DATA_W-1:0] read_data;
    logic [BUILDS-1:0] error;
    if (!$value$plusargs("regs=%s", vectors)) begin
      $display("FAIL test-comb-regs: no +regs= file");
      $fatal(1);
    end
    load_slots(vectors);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // every slot written with junk in the unused bits, the client build refusing groups 1 to 3
    for (int p = 0; p < PAGE_TYPES; p++) begin
      for (int t = 0; t < LLR_SENSE_SETS; t++) begin
        for (int g = 0; g < WL_GROUPS; g++) begin
          for (int w = 0; w < 2; w++) begin
            logic [APB_DATA_W-1:0] junk;
            junk = $urandom & 32'hE0E0_E0E0;
            expect_access(1'b1, llr_addr(p, t, g, w), words[p][t][g][w] | junk, 4'hF, {1'b0, g != 0
                          }, '0);
          end
        end
      end
    end

    // read back, unmapped slots reading as zero with pslverr
    for (int p = 0; p < PAGE_TYPES; p++) begin
      for (int t = 0; t < LLR_SENSE_SETS; t++) begin
        for (int g = 0; g < WL_GROUPS; g++) begin
          for (int w = 0; w < 2; w++) begin
            expect_access(1'b0, llr_addr(p, t, g, w), '0, 4'hF, {1'b0, g != 0}, {
                          words[p][t][g][w], (g == 0) ? words[p][t][g][w] : 32'h0});
          end
        end
      end
    end

    // tables at the combiner port: the client build shows group 0 for every group
    for (int p = 0; p < PAGE_TYPES; p++) begin
      for (int t = 0; t < LLR_SENSE_SETS; t++) begin
        for (int g = 0; g < WL_GROUPS; g++) begin
          if (hif_comb_llr[1][p][t][g] != tables[p][t][g]) begin
            fail($sformatf(
                 "enterprise table %0d %0d %0d: %h, expected %h",
                 p,
                 t,
                 g,
                 hif_comb_llr[1][p][t][g],
                 tables[p][t][g]
                 ));
          end
          if (hif_comb_llr[0][p][t][g] != tables[p][t][0]) begin
            fail($sformatf(
                 "client table %0d %0d %0d: %h, expected %h",
                 p,
                 t,
                 g,
                 hif_comb_llr[0][p][t][g],
                 tables[p][t][0]
                 ));
          end
        end
      end
    end

    // -16 in any entry and partial strobes are refused and change nothing
    for (int i = 0; i < 32; i++) begin
      int p;
      int t;
      int w;
      int entry;
      logic [APB_DATA_W-1:0] data;
      p = $urandom % PAGE_TYPES;
      t = $urandom % LLR_SENSE_SETS;
      w = $urandom % 2;
      entry = $urandom % 4;
      data = words[p][t][0][w] ^ 32'h0505_0505;
      data[8*entry+:LLR_W] = 5'b10000;
      expect_access(1'b1, llr_addr(p, t, 0, w), data, 4'hF, 2'b11, '0);
      data = words[p][t][0][w] ^ 32'h0303_0303;
      expect_access(1'b1, llr_addr(p, t, 0, w), data, 4'h7, 2'b11, '0);
      expect_access(1'b0, llr_addr(p, t, 0, w), '0, 4'hF, 2'b00, {
                    words[p][t][0][w], words[p][t][0][w]});
    end

    // unaligned addresses in the window are unmapped, and the retry table still answers
    expect_access(1'b0, LLR_BASE + 12'h002, '0, 4'hF, 2'b11, '0);
    expect_access(1'b1, RETRY_BASE + 12'h004, 32'h0000_005A, 4'hF, 2'b00, '0);
    expect_access(1'b0, RETRY_BASE + 12'h004, '0, 4'hF, 2'b00, {32'h5A, 32'h5A});

    $display("accesses %0d, refused %0d", accesses, refused_seen);
    if (errors != 0) begin
      $display("FAIL test-comb-regs: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS test-comb-regs");
    $finish;
  end

endmodule
