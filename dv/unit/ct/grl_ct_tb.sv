module grl_ct_tb;
  import grl_pkg::*;

  localparam logic [APB_ADDR_W-1:0] ADDR_CT_CTRL = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_CT_COUNT = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_CT_ADDR = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_CT_DATA = 12'h08C;
  localparam int unsigned LAYER_BASE = 'h1000;
  localparam int unsigned COLUMN_BASE = 'h1800;
  localparam int unsigned LIST_WORDS = 4096;
  localparam int unsigned REG_WAIT_LIMIT = 300;

  logic clk;
  logic rst_n;

  logic hif_ct_reg_valid;
  logic hif_ct_reg_write;
  logic [APB_ADDR_W-1:0] hif_ct_reg_addr;
  logic [APB_DATA_W-1:0] hif_ct_reg_wdata;
  logic ct_hif_reg_ready;
  logic [APB_DATA_W-1:0] ct_hif_reg_rdata;
  logic ct_hif_reg_error;
  logic [15:0] hif_ct_sq_head;
  logic [15:0] hif_ct_sq_tail;
  logic ct_hif_active_bank;
  code_ref_t hif_ct_rec_ref;
  code_rec_t ct_hif_rec;
  logic hif_ct_job_start_valid;
  logic hif_ct_job_start_bank;
  logic hif_ct_job_end_valid;
  logic hif_ct_job_end_bank;
  logic [CT_CLIENTS-1:0] client_ct_load_valid;
  ct_load_req_t [CT_CLIENTS-1:0] client_ct_load_req;
  logic [CT_CLIENTS-1:0] ct_client_load_ready;
  logic ct_client_beat_valid;
  ct_load_beat_t ct_client_beat;
  code_rec_t ct_client_rec;
  logic ct_client_inval_valid;
  logic ct_client_inval_bank;

  grl_code_table u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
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

  grl_ct_bind u_bind ();

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // reference model of the code table, kept at transaction level
  bit model_active;
  bit model_pending;
  logic [15:0] model_point;
  bit model_ring_cleared;
  int model_count[CT_BANKS];
  logic [CT_ADDR_W-1:0] model_index;
  bit model_bank;
  logic [CT_WORD_W-1:0] model_record[CT_BANKS][CT_CODES][CT_REC_WORDS];
  bit model_record_known[CT_BANKS][CT_CODES][CT_REC_WORDS];
  logic [19:0] model_edge[CT_BANKS][LIST_WORDS];
  bit model_edge_known[CT_BANKS][LIST_WORDS];
  bit inval_expected[$];

  // the host lookup answers one cycle late, against the records of the cycle of its reference
  bit lookup_armed;
  bit lookup_known;
  code_ref_t lookup_ref;
  logic [CT_WORD_W-1:0] lookup_words[CT_REC_WORDS];

  // load bookkeeping per client
  bit load_open[CT_CLIENTS];
  code_ref_t load_code[CT_CLIENTS];
  list_e load_list[CT_CLIENTS];
  int load_next[CT_CLIENTS];
  int load_edges[CT_CLIENTS];
  int loads_done[CT_CLIENTS];
  int grant_order[$];

  // counters
  longint unsigned cycle;
  bit reset_seen;
  int passed_over[CT_CLIENTS];
  int errors;
  int accesses;
  int refusals;
  int beats;
  int beat_cycles_busy;
  int inval_pulses;
  int reg_wait;
  int reg_wait_max;
  bit span_armed;
  longint unsigned span_start;
  int span_beats;
  longint unsigned last_beat_cycle;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  `include "grl_ct_tb_model.svh"

  `include "grl_ct_tb_monitor.svh"

  `include "grl_ct_tb_drive.svh"

  `include "grl_ct_tb_cases.svh"

  initial begin
    cycle = 0;
    reset_seen = 1'b0;
    errors = 0;
    accesses = 0;
    refusals = 0;
    beats = 0;
    beat_cycles_busy = 0;
    inval_pulses = 0;
    reg_wait = 0;
    reg_wait_max = 0;
    span_armed = 1'b0;
    passed_over = '{default: 0};
    loads_done = '{default: 0};
    model_record_known = '{default: 1'b0};
    model_edge_known = '{default: 1'b0};
    rst_n = 1'b0;
    hif_ct_reg_valid = 1'b0;
    hif_ct_reg_write = 1'b0;
    hif_ct_reg_addr = ADDR_CT_CTRL;
    hif_ct_reg_wdata = '0;
    hif_ct_sq_head = '0;
    hif_ct_sq_tail = '0;
    hif_ct_rec_ref = '0;
    hif_ct_job_start_valid = 1'b0;
    hif_ct_job_start_bank = 1'b0;
    hif_ct_job_end_valid = 1'b0;
    hif_ct_job_end_bank = 1'b0;
    client_ct_load_valid = '0;
    client_ct_load_req = '0;

    phase("reset access");
    test_reset_access();
    phase("registers");
    test_registers();
    phase("refusals");
    test_refusals();
    phase("flip");
    test_flip();

    // fill both banks, the idle one first, flipping between them
    phase("fill");
    if (model_active != 1'b0) begin
      flip_and_wait(1'b0);
    end
    for (int code = 0; code < CT_CODES; code++) begin
      fill_code(1'b1, code, (code == 0) ? 1 : (code == 1) ? 256 : (code == 6) ? 30 : $urandom_range(
                2, 40));
    end
    flip_and_wait(1'b1);
    for (int code = 0; code < CT_CODES; code++) begin
      fill_code(1'b0, code, (code == 7) ? 3 : (code == 6) ? 24 : $urandom_range(1, 64));
    end
    read_back(1'b0, 2);
    read_back(1'b1, 1);

    phase("counts");
    test_counts();
    phase("loads");
    test_loads();
    phase("access during load");
    test_access_during_load();
    phase("random mix");
    test_random_mix();
    phase("reset in load");
    test_reset_in_load();
    test_registers();
    idle(10);

    if (inval_expected.size() != 0) begin
      fail("invalidation pulses missing");
    end
    if (reg_wait_max < 3) begin
      fail("no register access waited for a load");
    end
    if (accesses < 10000 || beats < 1000 || refusals < 20) begin
      fail($sformatf(
           "too little traffic: %0d accesses, %0d refusals, %0d beats", accesses, refusals, beats));
    end
    $display("accesses %0d refused %0d beats %0d invalidations %0d longest register wait %0d",
             accesses, refusals, beats, inval_pulses, reg_wait_max);
    if (errors != 0) begin
      $fatal(1, "FAIL grl_ct_tb: %0d errors", errors);
    end
    $display("TB PASS");
    $finish;
  end

  // a hang fails the test
  localparam longint unsigned CYCLE_LIMIT = 400000;

  always @(posedge clk) begin
    if (cycle == CYCLE_LIMIT) begin
      $fatal(1,
             "FAIL grl_ct_tb: no end after %0d cycles, %0d errors (register request %b at 0x%03x)",
             cycle, errors, hif_ct_reg_valid, hif_ct_reg_addr);
    end
  end

  task automatic phase(string name);
    $display("cycle %0d: %s", cycle, name);
    $fflush();
  endtask

  // random record lookups by the host interface side
  always @(negedge clk) begin
    hif_ct_rec_ref = code_ref_t'($urandom);
  end

endmodule
