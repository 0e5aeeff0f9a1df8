module grl_disp_env
  import grl_pkg::*;
#(
  parameter int STREAMS = 2,
  parameter int JOBS = 240
) (
  output bit finished,
  output int error_count
);

  localparam int CORES = STREAMS;
  localparam int DECS = 1 + CORES;
  localparam int COLS = NB_MAX;
  localparam int GEOMS = 6;
  localparam int WATCHDOG = 20000;

  // abort plans
  localparam int PLAN_NONE = 0;
  localparam int PLAN_FILL = 1;
  localparam int PLAN_DECODE = 2;
  localparam int PLAN_DONE = 3;
  localparam int PLAN_DRAIN = 4;
  localparam int PLAN_CHECKED = 5;

  // decoder bank states of the model
  localparam int HB_FREE = 0;
  localparam int HB_LOADING = 1;
  localparam int HB_QUEUED = 2;
  localparam int HB_DECODING = 3;
  localparam int HB_DONE = 4;
  localparam int HB_DONE_TAKEN = 5;
  localparam int HB_DRAINING = 6;
  localparam int HB_RELEASING = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [STREAMS-1:0] comb_disp_col_valid;
  comb_col_t [STREAMS-1:0] comb_disp_col;
  logic [STREAMS-1:0] disp_comb_col_ready;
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
  logic [CORES-1:0] disp_sdec_load_valid;
  sdec_load_t [CORES-1:0] disp_sdec_load;
  logic [CORES-1:0] sdec_disp_load_ready;
  logic [CORES-1:0][SDEC_BANKS-1:0] sdec_disp_bank_free;
  logic [CORES-1:0] sdec_disp_done_valid;
  sdec_done_t [CORES-1:0] sdec_disp_done;
  logic [CORES-1:0] disp_sdec_done_ready;
  logic [CORES-1:0] disp_sdec_cmd_valid;
  sdec_cmd_t [CORES-1:0] disp_sdec_cmd;
  logic [CORES-1:0] sdec_disp_cmd_ready;
  logic [CORES-1:0] sdec_disp_drain_valid;
  drain_col_t [CORES-1:0] sdec_disp_drain;
  logic [CORES-1:0] disp_sdec_drain_ready;
  logic disp_chk_col_valid;
  drain_col_t disp_chk_col;
  logic chk_disp_col_ready;
  logic chk_disp_verdict_valid;
  chk_verdict_t chk_disp_verdict;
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
  logic disp_hif_wr_cmd_valid;
  wr_cmd_t disp_hif_wr_cmd;
  logic hif_disp_wr_cmd_ready;
  logic disp_hif_wr_beat_valid;
  wr_beat_t disp_hif_wr_beat;
  logic hif_disp_wr_beat_ready;
  logic hif_wr_done_valid;
  wr_done_t hif_wr_done;

  grl_disp #(
      .STREAMS(STREAMS),
      .CORES  (CORES)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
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

  // test codes: Z = 512 with S = 0 and S = 256, Z = 256, a short code and the largest one
  bit g_z512[GEOMS] = '{1, 1, 1, 0, 0, 1};
  int g_cols[GEOMS] = '{72, 72, 16, 40, 40, 80};
  int g_rows[GEOMS] = '{8, 8, 4, 4, 4, 4};
  int g_shorten[GEOMS] = '{0, 1, 3, 0, 3, 0};

  function automatic int g_z(int g);
    return g_z512[g] ? Z_MAX : Z_HALF;
  endfunction

  function automatic int info_bits(int g);
    return (g_cols[g] - g_rows[g]) * g_z(g) - g_shorten[g] * Z_HALF;
  endfunction

  // jobs, one decode each, by tag
  bit live[TAGS];
  int j_stream[TAGS];
  int j_geom[TAGS];
  int j_plan[TAGS];
  bit j_soft[TAGS];
  bit j_error[TAGS];
  longint j_abort_cyc[TAGS];
  bit j_abort_req[TAGS];
  bit j_early_abort[TAGS];
  bit j_abort_in_fill[TAGS];
  longint j_abort_decode_cyc[TAGS];
  longint j_done_first_cyc[TAGS];
  bit j_conv[TAGS];
  int j_iter[TAGS];
  int j_iw[TAGS];
  int j_fw[TAGS];
  int j_corr[TAGS];
  int j_first_col[TAGS];
  int j_load_next[TAGS];
  bit j_drain_exp[TAGS];
  bit j_write[TAGS];
  bit bank_held[TAGS];
  bit buf_held[TAGS];
  bit j_finished[TAGS];
  int j_finish_wait[TAGS];
  int j_free_delay[TAGS];
  logic [Z_MAX-1:0] j_cols[TAGS][COLS];
  logic [Z_MAX-1:0][LLR_W-1:0] j_llr[TAGS][COLS];
  logic [Z_MAX-1:0] j_drained[TAGS][COLS];
  int j_chk_next[TAGS];
  logic [15:0] j_fold[TAGS];

  longint cyc = 0;
  bit reset_done = 0;
  int reset_left = 0;
  longint last_progress = 0;
  int errors = 0;
  int jobs_started = 0;
  int jobs_done = 0;

  // coverage counts
  int cov_geom[GEOMS];
  int cov_plan_discard[6];
  int cov_error = 0;
  int cov_writes = 0;
  int cov_free_cmd = 0;
  int cov_stream_grant[2];
  int cov_both_wait = 0;
  int cov_done_held = 0;
  int cov_converged = 0;
  int cov_failed = 0;
  int cov_stop = 0;
  int cov_stop_race = 0;
  int cov_reset_checked = 0;
  int cov_same_edge_abort = 0;
  int cov_abort_before_load = 0;
  int cov_two_waiting = 0;
  int cov_core_groups[2];
  int cov_soft_plan_discard[6];
  int cov_soft_drained_conv = 0;
  int cov_soft_drained_limit = 0;
  int cov_soft_released = 0;
  int cov_soft_error = 0;
  int cov_all_busy = 0;
  int cov_cores_loading = 0;
  int cov_soft_wait = 0;
  int cov_drain_sources[3];
  int jobs_lost = 0;

  task automatic fail(string msg);
    $display("ERROR streams %0d cycle %0d: %s", STREAMS, cyc, msg);
    errors++;
    error_count = errors;
    if (errors > 20) begin
      $display("FAIL test-disp");
      $fatal(1, "too many errors");
    end
  endtask

  // stream drivers
  int s_tag[2];
  int s_col[2];
  bit s_busy[2];
  int s_gap[2];
  bit s_waiting[2];
  int s_passed[2];
  int cov_max_passed = 0;

  // sequencer side
  typedef struct {
    int tag;
    int buffer;
    bit write;
    longint at;
  } outbuf_cmd_s;
  outbuf_cmd_s ob_queue[$];
  int abort_queue[$];

  typedef struct {
    int tag;
    bit is_soft;
    bit converged;
    bit discarded;
    int iterations;
    int initial_weight;
    int final_weight;
    longint at;
  } decode_exp_s;
  decode_exp_s decode_exp[$];

  typedef struct {
    int tag;
    bit syn_zero;
    bit crc_ok;
    int weight;
    int corrected;
    longint at;
  } check_exp_s;
  check_exp_s check_exp[$];

  // decoder models, the hard decoder then the soft cores
  int hb_state[DECS][HDEC_BANKS];
  int hb_tag[DECS][HDEC_BANKS];
  bit hb_stopped[DECS][HDEC_BANKS];
  int hb_timer[DECS][HDEC_BANKS];
  bit done_shown[DECS][HDEC_BANKS];
  logic [Z_MAX-1:0] hb_mem[DECS][HDEC_BANKS][COLS];
  int decode_queue[DECS][$];
  int decoding[DECS];
  int decode_timer[DECS];
  int done_queue[DECS][$];
  int drain_dec = -1;
  int drain_bank = -1;
  int drain_col = 0;
  bit s_wait_soft[2];

  // checker model
  int verdict_tag[$];
  longint verdict_at[$];

  // host write model
  int wr_tag = -1;
  int wr_beats_left = 0;
  int wr_beat_index = 0;
  int wr_done_tag[$];
  longint wr_done_at[$];

  function automatic bit payload_bit(int t, int p);
    int g = j_geom[t];
    int n = g_shorten[g] * Z_HALF + p;
    int c = n / g_z(g);
    int lane = n % g_z(g);
    return j_drained[t][c][lane];
  endfunction

  function automatic logic [AXI_DATA_W-1:0] payload_beat(int t, int beat);
    logic [AXI_DATA_W-1:0] value;
    for (int k = 0; k < AXI_DATA_W; k++) value[k] = payload_bit(t, beat * AXI_DATA_W + k);
    return value;
  endfunction

  function automatic logic [15:0] fold_col(logic [15:0] acc, logic [Z_MAX-1:0] bits, int c);
    logic [15:0] x = acc;
    for (int k = 0; k < Z_MAX / 16; k++) x ^= bits[16*k+:16];
    return {x[14:0], x[15]} ^ 16'(c);
  endfunction

  function automatic int pick_free_tag();
    int start = $urandom_range(TAGS - 1);
    for (int k = 0; k < TAGS; k++) begin
      int t = (start + k) % TAGS;
      if (!live[t]) return t;
    end
    return -1;
  endfunction

  task automatic start_job(int s);
    int t = pick_free_tag();
    int g;
    int r;
    if (t < 0) return;
    g = $urandom_range(GEOMS - 1);
    live[t] = 1;
    j_stream[t] = s;
    j_geom[t] = g;
    j_soft[t] = ($urandom_range(99) < 45);
    j_error[t] = ($urandom_range(99) < 10);
    r = $urandom_range(99);
    j_plan[t] = r < 50 ? PLAN_NONE : r < 60 ? PLAN_FILL : r < 70 ? PLAN_DECODE :
        r < 80 ? PLAN_DONE : r < 88 ? PLAN_DRAIN : PLAN_CHECKED;
    j_abort_cyc[t] = -1;
    j_abort_req[t] = 0;
    j_early_abort[t] = $urandom_range(1);
    j_abort_in_fill[t] = 0;
    j_abort_decode_cyc[t] = -1;
    j_done_first_cyc[t] = -1;
    j_conv[t] = ($urandom_range(99) < 70);
    j_iter[t] = $urandom_range(1, 40);
    j_iw[t] = $urandom_range(1, 8000);
    j_fw[t] = j_conv[t] ? 0 : $urandom_range(1, 8000);
    j_corr[t] = $urandom_range(0, 65535);
    j_first_col[t] = g_shorten[g] * Z_HALF / g_z(g);
    j_load_next[t] = j_first_col[t];
    j_drain_exp[t] = 0;
    j_write[t] = 0;
    bank_held[t] = 0;
    buf_held[t] = 0;
    j_finished[t] = 0;
    j_chk_next[t] = 0;
    j_fold[t] = '0;
    for (int c = 0; c < COLS; c++) begin
      logic [Z_MAX*LLR_W-1:0] llr_bits;
      for (int k = 0; k < Z_MAX / 32; k++) j_cols[t][c][32*k+:32] = $urandom;
      // filled flat, because a part-select of the lane array counts lanes rather than bits
      if (j_soft[t]) begin
        for (int k = 0; k < Z_MAX * LLR_W / 32; k++) llr_bits[32*k+:32] = $urandom;
        j_llr[t][c] = llr_bits;
      end
    end
    s_tag[s]  = t;
    s_col[s]  = j_first_col[t];
    s_busy[s] = 1;
    cov_geom[g]++;
    jobs_started++;
  endtask

  function automatic comb_col_t stream_col(int s);
    comb_col_t col;
    int t = s_tag[s];
    int g = j_geom[t];
    col = '0;
    col.tag = TAG_W'(t);
    col.code = '{bank: 1'b0, code: CT_CODE_W'(g)};
    col.is_soft = j_soft[t];
    col.llr = j_soft[t] ? j_llr[t][s_col[s]] : '0;
    col.first = (s_col[s] == j_first_col[t]);
    col.last = (s_col[s] == g_cols[g] - 1);
    col.error = j_error[t] && (s_col[s] == g_cols[g] - 1 || s_col[s] == j_first_col[t] + 1);
    col.col = COL_W'(s_col[s]);
    col.hard = j_cols[t][s_col[s]];
    return col;
  endfunction

  task automatic request_abort(int t);
    if (j_abort_req[t]) return;
    j_abort_req[t] = 1;
    abort_queue.push_back(t);
  endtask

  task automatic finish_job(int t);
    j_finished[t] = 1;
    j_finish_wait[t] = 0;
    j_free_delay[t] = $urandom_range(0, 20);
  endtask

  function automatic bit aborted_by(int t, longint at);
    return j_abort_cyc[t] >= 0 && j_abort_cyc[t] <= at;
  endfunction

  // one process samples every port at the clock edge and drives with nonblocking assignments
  initial begin
    comb_disp_col_valid = '0;
    comb_disp_col = '0;
    hdec_disp_load_ready = 1'b0;
    hdec_disp_bank_free = '0;
    hdec_disp_done_valid = 1'b0;
    hdec_disp_done = '0;
    hdec_disp_cmd_ready = 1'b0;
    hdec_disp_drain_valid = 1'b0;
    hdec_disp_drain = '0;
    sdec_disp_load_ready = '0;
    sdec_disp_bank_free = '0;
    sdec_disp_done_valid = '0;
    sdec_disp_done = '0;
    sdec_disp_cmd_ready = '0;
    sdec_disp_drain_valid = '0;
    sdec_disp_drain = '0;
    chk_disp_col_ready = 1'b0;
    chk_disp_verdict_valid = 1'b0;
    chk_disp_verdict = '0;
    seq_disp_outbuf_valid = 1'b0;
    seq_disp_outbuf = '0;
    seq_disp_abort_valid = 1'b0;
    seq_disp_abort_tag = '0;
    hif_disp_wr_cmd_ready = 1'b0;
    hif_disp_wr_beat_ready = 1'b0;
    hif_wr_done_valid = 1'b0;
    hif_wr_done = '0;
    for (int d = 0; d < DECS; d++) begin
      decoding[d] = -1;
      decode_timer[d] = 0;
      for (int b = 0; b < HDEC_BANKS; b++) begin
        hb_state[d][b]   = HB_FREE;
        done_shown[d][b] = 0;
      end
    end
    for (int s = 0; s < 2; s++) begin
      s_busy[s] = 0;
      s_gap[s]  = 0;
    end
    finished = 0;
    error_count = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    if (finished) begin
      comb_disp_col_valid <= '0;
    end else if (reset_left > 0) begin
      cyc++;
      last_progress = cyc;
      check_reset_outputs();
      reset_left--;
      if (reset_left == 0) begin
        // leave reset with a real first column already offered
        rst_n <= 1'b1;
        comb_disp_col_valid <= '0;
        for (int s = 0; s < STREAMS; s++) begin
          start_job(s);
          if (s_busy[s]) begin
            comb_disp_col_valid[s] <= 1'b1;
            comb_disp_col[s] <= stream_col(s);
          end
        end
      end
    end else if (rst_n) begin
      cyc++;
      check_held();
      sample_and_model();
      if (jobs_started >= JOBS * STREAMS && live_count() == 0) begin
        finish_test();
      end
      if (cyc - last_progress > WATCHDOG) begin
        fail("no progress, possible hang");
        $display("FAIL test-disp");
        $fatal(1, "hang");
      end
      // one reset in mid traffic, columns offered while it is low
      if (!reset_done && jobs_started >= JOBS * STREAMS / 2 && disp_hif_wr_beat_valid) begin
        reset_done = 1;
        reset_left = 4;
        rst_n <= 1'b0;
        clear_models();
      end
    end
  end

  function automatic int live_count();
    int n = 0;
    for (int t = 0; t < TAGS; t++) n += live[t];
    return n;
  endfunction

  task automatic check_reset_outputs();
    if (disp_comb_col_ready != '0 || disp_hdec_load_valid || disp_hdec_done_ready ||
        disp_hdec_cmd_valid || disp_hdec_drain_ready || disp_chk_col_valid ||
        disp_seq_decode_valid || disp_seq_check_valid || disp_seq_outbuf_ready ||
        disp_hif_wr_cmd_valid || disp_hif_wr_beat_valid || disp_seq_tag_busy != '0 ||
        disp_sdec_load_valid != '0 || disp_sdec_done_ready != '0 || disp_sdec_cmd_valid != '0 ||
        disp_sdec_drain_ready != '0) begin
      fail("a port offers or accepts a transfer in reset");
    end
    cov_reset_checked++;
  endtask

  // everything in flight is lost with the reset, as in the whole block
  task automatic clear_models();
    for (int t = 0; t < TAGS; t++) begin
      if (live[t]) jobs_lost++;
      live[t] = 0;
      bank_held[t] = 0;
      buf_held[t] = 0;
    end
    for (int s = 0; s < 2; s++) begin
      s_busy[s] = 0;
      s_gap[s] = 0;
      s_waiting[s] = 0;
    end
    for (int d = 0; d < DECS; d++) begin
      for (int b = 0; b < HDEC_BANKS; b++) begin
        hb_state[d][b]   = HB_FREE;
        done_shown[d][b] = 0;
      end
      decode_queue[d].delete();
      done_queue[d].delete();
      decoding[d] = -1;
    end
    drain_dec  = -1;
    drain_bank = -1;
    verdict_tag.delete();
    verdict_at.delete();
    ob_queue.delete();
    abort_queue.delete();
    decode_exp.delete();
    check_exp.delete();
    wr_tag = -1;
    wr_done_tag.delete();
    wr_done_at.delete();
    hdec_disp_load_ready <= 1'b0;
    hdec_disp_bank_free <= '0;
    hdec_disp_done_valid <= 1'b0;
    hdec_disp_cmd_ready <= 1'b0;
    hdec_disp_drain_valid <= 1'b0;
    sdec_disp_load_ready <= '0;
    sdec_disp_bank_free <= '0;
    sdec_disp_done_valid <= '0;
    sdec_disp_cmd_ready <= '0;
    sdec_disp_drain_valid <= '0;
    chk_disp_col_ready <= 1'b0;
    chk_disp_verdict_valid <= 1'b0;
    seq_disp_outbuf_valid <= 1'b0;
    seq_disp_abort_valid <= 1'b0;
    hif_disp_wr_cmd_ready <= 1'b0;
    hif_disp_wr_beat_ready <= 1'b0;
    hif_wr_done_valid <= 1'b0;
    // a column offered during reset must not be taken
    comb_disp_col_valid <= '1;
    for (int s = 0; s < STREAMS; s++) comb_disp_col[s] <= '{default: '0, first: 1'b1};
  endtask

  // a tag owning a bank or buffer in the model must read busy
  task automatic check_held();
    for (int t = 0; t < TAGS; t++) begin
      if ((bank_held[t] || buf_held[t]) && !disp_seq_tag_busy[t]) begin
        fail($sformatf(
             "tag %0d holds a %s but tag_busy is clear", t, bank_held[t] ? "bank" : "buffer"));
      end
    end
  endtask

  task automatic sample_and_model();
    // sampled handshakes of this edge, every decoder seen alike
    bit col_take[2];
    bit load_take[DECS];
    bit done_take[DECS];
    bit done_valid[DECS];
    bit cmd_take[DECS];
    bit drain_take[DECS];
    hdec_load_t load[DECS];
    logic [Z_MAX-1:0][LLR_W-1:0] load_llr[DECS];
    hdec_done_t done[DECS];
    hdec_cmd_t cmd[DECS];
    drain_col_t drain[DECS];
    bit chk_take = disp_chk_col_valid && chk_disp_col_ready;
    bit ob_take = seq_disp_outbuf_valid && disp_seq_outbuf_ready;
    bit wr_cmd_take = disp_hif_wr_cmd_valid && hif_disp_wr_cmd_ready;
    bit wr_beat_take = disp_hif_wr_beat_valid && hif_disp_wr_beat_ready;
    int waiting = 0;
    int dones = 0;
    int decoding_now = 0;

    load_take[0] = disp_hdec_load_valid && hdec_disp_load_ready;
    done_take[0] = hdec_disp_done_valid && disp_hdec_done_ready;
    done_valid[0] = hdec_disp_done_valid;
    cmd_take[0] = disp_hdec_cmd_valid && hdec_disp_cmd_ready;
    drain_take[0] = hdec_disp_drain_valid && disp_hdec_drain_ready;
    load[0] = disp_hdec_load;
    load_llr[0] = '0;
    done[0] = hdec_disp_done;
    cmd[0] = disp_hdec_cmd;
    drain[0] = hdec_disp_drain;
    for (int k = 0; k < CORES; k++) begin
      load_take[1+k] = disp_sdec_load_valid[k] && sdec_disp_load_ready[k];
      done_take[1+k] = sdec_disp_done_valid[k] && disp_sdec_done_ready[k];
      done_valid[1+k] = sdec_disp_done_valid[k];
      cmd_take[1+k] = disp_sdec_cmd_valid[k] && sdec_disp_cmd_ready[k];
      drain_take[1+k] = sdec_disp_drain_valid[k] && disp_sdec_drain_ready[k];
      load[1+k] = '{
          bank: disp_sdec_load[k].bank,
          tag: disp_sdec_load[k].tag,
          code: disp_sdec_load[k].code,
          first: disp_sdec_load[k].first,
          last: disp_sdec_load[k].last,
          col: disp_sdec_load[k].col,
          hard: '0
      };
      load_llr[1+k] = disp_sdec_load[k].llr;
      done[1+k] = '{
          bank: sdec_disp_done[k].bank,
          tag: sdec_disp_done[k].tag,
          converged: sdec_disp_done[k].converged,
          stopped: sdec_disp_done[k].stopped,
          iterations: sdec_disp_done[k].iterations,
          initial_weight: '0,
          final_weight: sdec_disp_done[k].final_weight
      };
      cmd[1+k] = '{bank: disp_sdec_cmd[k].bank, cmd: disp_sdec_cmd[k].cmd};
      drain[1+k] = sdec_disp_drain[k];
    end

    for (int s = 0; s < 2; s++) col_take[s] = 0;
    for (int s = 0; s < STREAMS; s++) begin
      col_take[s] = comb_disp_col_valid[s] && disp_comb_col_ready[s];
      if (comb_disp_col_valid[s] && !disp_comb_col_ready[s]) waiting++;
      if (comb_disp_col_valid[s] && !disp_comb_col_ready[s] && s_waiting[s] && s_wait_soft[s] &&
          sdec_disp_bank_free == '0) begin
        cov_soft_wait++;
      end
    end
    if (waiting == 2 && hdec_disp_bank_free == '0) cov_both_wait++;

    // every decoder decoding while a drain runs
    for (int d = 0; d < DECS; d++) if (decoding[d] >= 0) decoding_now++;
    if (decoding_now == DECS && drain_dec >= 0) cov_all_busy++;
    if (CORES == 2 && load_take[1] && load_take[DECS-1]) cov_cores_loading++;

    // streams
    for (int s = 0; s < STREAMS; s++) begin
      if (col_take[s]) begin
        int t = s_tag[s];
        last_progress = cyc;
        if (comb_disp_col[s].first) begin
          bank_held[t] = 1;
          cov_stream_grant[s]++;
          s_waiting[s] = 1;
          s_wait_soft[s] = j_soft[t];
          s_passed[s] = 0;
        end
        // abort as the first column is taken, often before a bank is granted, or mid group
        if (j_plan[t] == PLAN_FILL && j_early_abort[t] && comb_disp_col[s].first) request_abort(t);
        if (j_plan[t] == PLAN_FILL && s_col[s] == (j_first_col[t] + g_cols[j_geom[t]]) / 2) begin
          request_abort(t);
        end
        if (comb_disp_col[s].last) begin
          s_busy[s] = 0;
          s_gap[s]  = $urandom_range(0, 6);
        end else begin
          s_col[s]++;
        end
      end
    end

    // decoder load ports
    for (int d = 0; d < DECS; d++) begin
      if (load_take[d]) begin
        int b = load[d].bank;
        int t = load[d].tag;
        if (load[d].first) begin
          if (hb_state[d][b] != HB_FREE) begin
            fail($sformatf("first column into bank %0d of decoder %0d not free", b, d));
          end
          hb_state[d][b] = HB_LOADING;
          hb_tag[d][b] = t;
          hb_stopped[d][b] = 0;
          for (int c = 0; c < COLS; c++) hb_mem[d][b][c] = '0;
          if (d > 0) cov_core_groups[d-1]++;
        end else if (hb_state[d][b] != HB_LOADING || hb_tag[d][b] != t) begin
          fail($sformatf(
               "column of tag %0d into bank %0d of decoder %0d owned by %0d (state %0d)",
               t,
               b,
               d,
               hb_tag[d][b],
               hb_state[d][b]
               ));
        end
        if (!live[t] || j_soft[t] != (d > 0) || load[d].col != COL_W'(j_load_next[t]) ||
            (d == 0 && load[d].hard != j_cols[t][j_load_next[t]]) ||
            (d > 0 && load_llr[d] != j_llr[t][j_load_next[t]]) ||
            load[d].code.code != CT_CODE_W'(j_geom[t]) ||
            load[d].first != (j_load_next[t] == j_first_col[t]) ||
            load[d].last != (j_load_next[t] == g_cols[j_geom[t]] - 1)) begin
          fail($sformatf(
               "load column mismatch on decoder %0d tag %0d col %0d expected %0d",
               d,
               t,
               load[d].col,
               j_load_next[t]
               ));
        end
        // a soft core decides on the llr signs
        if (d == 0) begin
          hb_mem[d][b][load[d].col] = load[d].hard;
        end else begin
          for (int lane = 0; lane < Z_MAX; lane++) begin
            hb_mem[d][b][load[d].col][lane] = load_llr[d][lane][LLR_W-1];
          end
        end
        // round robin: a waiting stream sees at most two groups of the other
        // stream start first on the kind of decoder it waits for
        if (load[d].first && live[t]) begin
          s_waiting[j_stream[t]] = 0;
          for (int o = 0; o < STREAMS; o++) begin
            if (o != j_stream[t] && s_waiting[o] && s_wait_soft[o] == j_soft[t]) begin
              s_passed[o]++;
              if (s_passed[o] > cov_max_passed) cov_max_passed = s_passed[o];
              if (s_passed[o] > 2) fail($sformatf("stream %0d passed over for a bank", o));
            end
          end
        end
        j_load_next[t]++;
        if (load[d].last) begin
          hb_state[d][b] = HB_QUEUED;
          decode_queue[d].push_back(b);
        end
      end
    end

    // decoder commands
    for (int d = 0; d < DECS; d++) begin
      if (cmd_take[d]) begin
        int b = cmd[d].bank;
        int t = hb_tag[d][b];
        case (cmd[d].cmd)
          BANK_CMD_STOP: begin
            cov_stop++;
            if (!(j_error[t] || j_abort_cyc[t] >= 0))
              fail($sformatf("stop for tag %0d never aborted", t));
            case (hb_state[d][b])
              HB_QUEUED: begin
                int index[$] = decode_queue[d].find_first_index(x) with (x == b);
                if (index.size() > 0) decode_queue[d].delete(index[0]);
                hb_stopped[d][b] = 1;
                hb_state[d][b]   = HB_DONE;
                done_queue[d].push_back(b);
              end
              HB_DECODING: begin
                hb_stopped[d][b] = 1;
                decode_timer[d]  = decode_timer[d] > 2 ? 2 : decode_timer[d];
              end
              HB_DONE, HB_DONE_TAKEN: cov_stop_race++;
              default: fail($sformatf("stop for bank %0d in state %0d", b, hb_state[d][b]));
            endcase
          end
          BANK_CMD_RELEASE: begin
            if (hb_state[d][b] != HB_DONE_TAKEN)
              fail($sformatf("release of bank %0d in state %0d", b, hb_state[d][b]));
            if (j_drain_exp[t]) fail($sformatf("release of tag %0d that is to be drained", t));
            if (d > 0) cov_soft_released++;
            hb_state[d][b] = HB_RELEASING;
            hb_timer[d][b] = $urandom_range(0, 2);
            bank_held[t]   = 0;
            finish_job(t);
          end
          BANK_CMD_DRAIN: begin
            if (hb_state[d][b] != HB_DONE_TAKEN)
              fail($sformatf("drain of bank %0d in state %0d", b, hb_state[d][b]));
            if (!j_drain_exp[t]) fail($sformatf("drain of tag %0d that is not to be drained", t));
            if (drain_dec >= 0) fail("second drain while one runs");
            hb_state[d][b] = HB_DRAINING;
            drain_dec = d;
            drain_bank = b;
            drain_col = 0;
            cov_drain_sources[d]++;
          end
          default: fail("unknown bank command");
        endcase
      end
    end

    // decode results, one taken per cycle over all decoders
    for (int d = 0; d < DECS; d++) begin
      if (done_take[d]) begin
        int b = done[d].bank;
        int t = hb_tag[d][b];
        bit discard = done[d].stopped || j_error[t] || aborted_by(t, cyc);
        bit conv = done[d].converged && !discard;
        // a soft decode that ran to its end is drained whatever its outcome
        bit drained = (d > 0) ? !discard : conv;
        dones++;
        if (j_abort_cyc[t] == cyc && done[d].converged) cov_same_edge_abort++;
        last_progress = cyc;
        if (done_queue[d].size() == 0 || done_queue[d][0] != b) fail("done taken out of order");
        void'(done_queue[d].pop_front());
        if (j_error[t] && !done[d].stopped) fail($sformatf("error group tag %0d was decoded", t));
        if (j_abort_in_fill[t] && !done[d].stopped) begin
          fail($sformatf("group of tag %0d aborted while filling was decoded", t));
        end
        if (j_abort_decode_cyc[t] >= 0 && j_done_first_cyc[t] - j_abort_decode_cyc[t] > 30 &&
            !done[d].stopped) begin
          fail($sformatf("decode of aborted tag %0d was not stopped", t));
        end
        hb_state[d][b]   = HB_DONE_TAKEN;
        done_shown[d][b] = 0;
        j_drain_exp[t]   = drained;
        if (drained) begin
          buf_held[t] = 1;
          cov_converged++;
          if (d > 0 && conv) cov_soft_drained_conv++;
          if (d > 0 && !conv) cov_soft_drained_limit++;
        end else begin
          cov_failed++;
          if (discard) cov_plan_discard[j_plan[t]]++;
          if (discard && d > 0) cov_soft_plan_discard[j_plan[t]]++;
        end
        if (j_error[t]) cov_error++;
        if (j_error[t] && d > 0) cov_soft_error++;
        decode_exp.push_back('{tag: t, is_soft: d > 0, converged: conv, discarded: discard,
                             iterations: done[d].iterations,
                             initial_weight: done[d].initial_weight,
                             final_weight: done[d].final_weight, at: cyc});
      end else if (done_valid[d]) begin
        int t = hb_tag[d][done[d].bank];
        cov_done_held++;
        if (j_plan[t] == PLAN_DONE) request_abort(t);
      end
    end
    if (dones > 1) fail("two decode results taken in one cycle");

    // drain to the dispatcher, only from the decoder that was told to drain
    for (int d = 0; d < DECS; d++) begin
      if (drain_take[d]) begin
        int b = drain_bank;
        int t = hb_tag[d][b];
        if (d != drain_dec) fail($sformatf("drain column taken from decoder %0d", d));
        if (drain[d].last) begin
          hb_state[d][b] = HB_FREE;
          drain_dec = -1;
          drain_bank = -1;
          bank_held[t] = 0;
        end else begin
          if (drain_col == 1 && j_plan[t] == PLAN_DRAIN) request_abort(t);
          drain_col++;
        end
      end
    end

    // checker
    if (chk_take) begin
      int t = disp_chk_col.tag;
      int c = j_chk_next[t];
      int g = j_geom[t];
      if (!live[t] || disp_chk_col.col != COL_W'(c) || disp_chk_col.bits != j_drained[t][c] ||
          disp_chk_col.first != (c == 0) || disp_chk_col.last != (c == g_cols[g] - 1) ||
          disp_chk_col.geom.n_cols != COL_W'(g_cols[g])) begin
        fail($sformatf(
             "checker column mismatch tag %0d col %0d expected %0d", t, disp_chk_col.col, c));
      end
      j_fold[t] = fold_col(j_fold[t], disp_chk_col.bits, c);
      j_chk_next[t]++;
      if (disp_chk_col.last) begin
        verdict_tag.push_back(t);
        verdict_at.push_back(cyc + $urandom_range(1, 8));
      end
    end

    // dispatcher reports
    if (disp_seq_decode_valid) begin
      if (decode_exp.size() == 0) begin
        fail("unexpected decode report");
      end else begin
        decode_exp_s e = decode_exp.pop_front();
        if (disp_seq_decode.tag != TAG_W'(e.tag) || disp_seq_decode.converged != e.converged ||
            disp_seq_decode.discarded != e.discarded || disp_seq_decode.is_soft != e.is_soft ||
            disp_seq_decode.iterations != ITER_W'(e.iterations) ||
            disp_seq_decode.initial_weight != SYN_WEIGHT_W'(e.initial_weight) ||
            disp_seq_decode.final_weight != SYN_WEIGHT_W'(e.final_weight) || cyc - e.at > 3) begin
          fail($sformatf(
               "decode report tag %0d conv %0d disc %0d, expected tag %0d conv %0d disc %0d",
               disp_seq_decode.tag,
               disp_seq_decode.converged,
               disp_seq_decode.discarded,
               e.tag,
               e.converged,
               e.discarded
               ));
        end
      end
    end
    foreach (decode_exp[i]) if (cyc - decode_exp[i].at > 3) fail("decode report missing");

    if (disp_seq_check_valid) begin
      if (check_exp.size() == 0) begin
        fail("unexpected check report");
      end else begin
        check_exp_s e = check_exp.pop_front();
        int t = e.tag;
        if (disp_seq_check.tag != TAG_W'(t) || disp_seq_check.syn_zero != e.syn_zero ||
            disp_seq_check.crc_ok != e.crc_ok || disp_seq_check.pass != (e.syn_zero && e.crc_ok) ||
            disp_seq_check.weight != SYN_WEIGHT_W'(e.weight) ||
            disp_seq_check.corrected != CORRECTED_W'(e.corrected) || cyc - e.at > 3) begin
          fail($sformatf("check report mismatch tag %0d", t));
        end
        if (j_plan[t] == PLAN_CHECKED) request_abort(t);
        ob_queue.push_back('{tag: t, buffer: disp_seq_check.out_buf, write: 0,
                           at: cyc + $urandom_range(1, 12)});
      end
    end
    foreach (check_exp[i]) if (cyc - check_exp[i].at > 3) fail("check report missing");

    // sequencer output buffer command
    if (ob_take) begin
      int t = seq_disp_outbuf.tag;
      void'(ob_queue.pop_front());
      last_progress = cyc;
      if (seq_disp_outbuf.write) begin
        j_write[t] = 1;
        cov_writes++;
      end else begin
        cov_free_cmd++;
        buf_held[t] = 0;
        finish_job(t);
      end
    end

    // host write side
    if (wr_cmd_take) begin
      int t = disp_hif_wr_cmd.tag;
      if (wr_tag >= 0) fail("write command before the last beat of the previous one");
      if (!j_write[t]) fail($sformatf("write command for tag %0d not commanded", t));
      if (disp_hif_wr_cmd.beats != OUT_BEAT_W'(info_bits(j_geom[t]) / AXI_DATA_W)) begin
        fail($sformatf(
             "write of tag %0d has %0d beats, expected %0d",
             t,
             disp_hif_wr_cmd.beats,
             info_bits(
                 j_geom[t]
             ) / AXI_DATA_W
             ));
      end
      wr_tag = t;
      wr_beats_left = info_bits(j_geom[t]) / AXI_DATA_W;
      wr_beat_index = 0;
    end else if (wr_beat_take) begin
      if (wr_tag < 0) begin
        fail("write beat without a command");
      end else begin
        last_progress = cyc;
        if (disp_hif_wr_beat.data != payload_beat(wr_tag, wr_beat_index)) begin
          fail($sformatf("payload beat %0d of tag %0d differs", wr_beat_index, wr_tag));
        end
        if (disp_hif_wr_beat.last != (wr_beats_left == 1)) begin
          fail($sformatf("last flag wrong on beat %0d of tag %0d", wr_beat_index, wr_tag));
        end
        wr_beat_index++;
        wr_beats_left--;
        if (wr_beats_left == 0) begin
          wr_done_tag.push_back(wr_tag);
          // long write responses let both buffers wait for their done
          wr_done_at.push_back(cyc + ($urandom_range(99) < 70 ? $urandom_range(1, 25
                               ) : $urandom_range(50, 300)));
          wr_tag = -1;
        end
      end
    end
    if (wr_cmd_take && wr_beat_take) fail("beat offered together with its command");

    // finished jobs must drop tag_busy within a few cycles
    for (int t = 0; t < TAGS; t++) begin
      if (live[t] && j_finished[t]) begin
        if (disp_seq_tag_busy[t]) begin
          j_finish_wait[t]++;
          if (j_finish_wait[t] > 4) begin
            fail($sformatf("tag %0d still busy after all its resources were released", t));
            j_finish_wait[t] = -1000;
          end
        end else if (j_free_delay[t] > 0) begin
          j_free_delay[t]--;
        end else begin
          live[t] = 0;
          jobs_done++;
          last_progress = cyc;
        end
      end
    end

    drive();
  endtask

  task automatic drive();
    // stream columns
    for (int s = 0; s < STREAMS; s++) begin
      bit hold = comb_disp_col_valid[s] && !disp_comb_col_ready[s];
      if (!hold) begin
        comb_disp_col_valid[s] <= 1'b0;
        if (!s_busy[s] && s_gap[s] > 0) begin
          s_gap[s]--;
        end else begin
          if (!s_busy[s] && jobs_started < JOBS * STREAMS) start_job(s);
          if (s_busy[s] && $urandom_range(
                  99
              ) < 85 && !(comb_disp_col_valid[s] && comb_disp_col[s].last)) begin
            comb_disp_col_valid[s] <= 1'b1;
            comb_disp_col[s] <= stream_col(s);
          end
        end
      end
    end

    // decoder models: bank free flags, serial decode per decoder, done and drain
    for (int d = 0; d < DECS; d++) begin
      bit cur_valid;
      bit cur_ready;
      bit cur_last;
      bit done_out_valid;
      hdec_done_t done_out;
      bit drain_hold;
      bit drain_out_valid;
      drain_col_t drain_out;

      for (int b = 0; b < HDEC_BANKS; b++) begin
        if (hb_state[d][b] == HB_RELEASING) begin
          if (hb_timer[d][b] == 0) hb_state[d][b] = HB_FREE;
          else hb_timer[d][b]--;
        end
      end
      if (decoding[d] < 0 && decode_queue[d].size() > 0) begin
        decoding[d] = decode_queue[d].pop_front();
        hb_state[d][decoding[d]] = HB_DECODING;
        decode_timer[d] = (d > 0) ? $urandom_range(30, 200) : $urandom_range(8, 120);
        if (j_plan[hb_tag[d][decoding[d]]] == PLAN_DECODE) request_abort(hb_tag[d][decoding[d]]);
      end else if (decoding[d] >= 0) begin
        if (decode_timer[d] == 0) begin
          hb_state[d][decoding[d]] = HB_DONE;
          done_queue[d].push_back(decoding[d]);
          decoding[d] = -1;
        end else begin
          decode_timer[d]--;
        end
      end

      done_out_valid = 1'b0;
      done_out = '0;
      if (done_queue[d].size() > 0) begin
        int b = done_queue[d][0];
        int t = hb_tag[d][b];
        // some aborts meet the result in the cycle it is first offered
        if (j_plan[t] == PLAN_DONE && !done_shown[d][b] && $urandom_range(1) == 1) request_abort(t);
        if (!done_shown[d][b]) j_done_first_cyc[t] = cyc;
        done_shown[d][b] = 1;
        done_out_valid = 1'b1;
        done_out = '{
            bank: HDEC_BANK_W'(b),
            tag: TAG_W'(t),
            converged: j_conv[t] && !hb_stopped[d][b],
            stopped: hb_stopped[d][b],
            iterations: ITER_W'(hb_stopped[d][b] ? 0 : j_iter[t]),
            initial_weight: SYN_WEIGHT_W'((d > 0) ? 0 : j_iw[t]),
            final_weight: SYN_WEIGHT_W'(j_fw[t])
        };
      end

      if (d == 0) begin
        cur_valid = hdec_disp_drain_valid;
        cur_ready = disp_hdec_drain_ready;
        cur_last  = hdec_disp_drain.last;
      end else begin
        cur_valid = sdec_disp_drain_valid[d-1];
        cur_ready = disp_sdec_drain_ready[d-1];
        cur_last  = sdec_disp_drain[d-1].last;
      end
      drain_hold = cur_valid && !cur_ready;
      drain_out_valid = 1'b0;
      drain_out = '0;
      if (!drain_hold && drain_dec == d && $urandom_range(
              99
          ) < 80 && !(cur_valid && cur_last)) begin
        int b = drain_bank;
        int t = hb_tag[d][b];
        int g = j_geom[t];
        logic [Z_MAX-1:0] bits = hb_mem[d][b][drain_col];
        if (drain_col % 3 == 0) bits[(t*7+drain_col)%g_z(g)] ^= 1'b1;
        j_drained[t][drain_col] = bits;
        drain_out_valid = 1'b1;
        drain_out = '{
            tag: TAG_W'(t),
            code: '{bank: 1'b0, code: CT_CODE_W'(g)},
            geom: '{
                z512: g_z512[g],
                n_cols: COL_W'(g_cols[g]),
                m_rows: 4'(g_rows[g]),
                shorten: SHORTEN_W'(g_shorten[g])
            },
            first: drain_col == 0,
            last: drain_col == g_cols[g] - 1,
            col: COL_W'(drain_col),
            bits: bits,
            corrected: CORRECTED_W'(drain_col == g_cols[g] - 1 ? j_corr[t] : $urandom)
        };
      end

      if (d == 0) begin
        for (int b = 0; b < HDEC_BANKS; b++) hdec_disp_bank_free[b] <= (hb_state[d][b] == HB_FREE);
        hdec_disp_load_ready <= ($urandom_range(99) < 75);
        hdec_disp_cmd_ready  <= ($urandom_range(99) < 60);
        hdec_disp_done_valid <= done_out_valid;
        if (done_out_valid) hdec_disp_done <= done_out;
        if (!drain_hold) begin
          hdec_disp_drain_valid <= drain_out_valid;
          if (drain_out_valid) hdec_disp_drain <= drain_out;
        end
      end else begin
        // a core being loaded takes a column every cycle
        bit loading = 0;
        for (int b = 0; b < HDEC_BANKS; b++) begin
          sdec_disp_bank_free[d-1][b] <= (hb_state[d][b] == HB_FREE);
          if (hb_state[d][b] == HB_LOADING) loading = 1;
        end
        sdec_disp_load_ready[d-1] <= loading || ($urandom_range(99) < 50);
        sdec_disp_cmd_ready[d-1]  <= ($urandom_range(99) < 60);
        sdec_disp_done_valid[d-1] <= done_out_valid;
        if (done_out_valid) begin
          sdec_disp_done[d-1] <= '{
              bank: done_out.bank,
              tag: done_out.tag,
              converged: done_out.converged,
              stopped: done_out.stopped,
              iterations: done_out.iterations,
              final_weight: done_out.final_weight
          };
        end
        if (!drain_hold) begin
          sdec_disp_drain_valid[d-1] <= drain_out_valid;
          if (drain_out_valid) sdec_disp_drain[d-1] <= drain_out;
        end
      end
    end

    // checker model
    chk_disp_col_ready <= ($urandom_range(99) < 55);
    chk_disp_verdict_valid <= 1'b0;
    if (verdict_at.size() > 0 && verdict_at[0] <= cyc) begin
      int t = verdict_tag.pop_front();
      logic [15:0] f = j_fold[t];
      bit syn_zero = f[0] | f[1];
      bit crc_ok = f[2] | f[3] | f[4];
      int weight = syn_zero ? 0 : int'(f[15:5]);
      void'(verdict_at.pop_front());
      chk_disp_verdict_valid <= 1'b1;
      chk_disp_verdict <= '{
          tag: TAG_W'(t),
          syn_zero: syn_zero,
          crc_ok: crc_ok,
          weight: SYN_WEIGHT_W'(weight)
      };
      check_exp.push_back('{tag: t, syn_zero: syn_zero, crc_ok: crc_ok, weight: weight,
                          corrected: j_corr[t], at: cyc + 1});
    end

    // sequencer: aborts and output buffer commands
    seq_disp_abort_valid <= 1'b0;
    if (abort_queue.size() > 0) begin
      int t = abort_queue.pop_front();
      seq_disp_abort_valid <= 1'b1;
      seq_disp_abort_tag   <= TAG_W'(t);
      if (j_abort_cyc[t] < 0) j_abort_cyc[t] = cyc + 1;
      if (live[t] && bank_held[t] && j_load_next[t] == j_first_col[t]) cov_abort_before_load++;
      if (live[t] && j_load_next[t] <= g_cols[j_geom[t]] - 1) j_abort_in_fill[t] = 1;
      for (int d = 0; d < DECS; d++) begin
        for (int b = 0; b < HDEC_BANKS; b++) begin
          if (hb_tag[d][b] == t && (hb_state[d][b] == HB_QUEUED || hb_state[d][b] == HB_DECODING) &&
              j_abort_decode_cyc[t] < 0) begin
            j_abort_decode_cyc[t] = cyc;
          end
        end
      end
    end
    if (!(seq_disp_outbuf_valid && !disp_seq_outbuf_ready)) begin
      seq_disp_outbuf_valid <= 1'b0;
      if (ob_queue.size() > 0 && ob_queue[0].at <= cyc &&
          !(seq_disp_outbuf_valid && disp_seq_outbuf_ready)) begin
        int t = ob_queue[0].tag;
        bit pass = j_fold[t][0] | j_fold[t][1];
        pass = pass && (j_fold[t][2] | j_fold[t][3] | j_fold[t][4]);
        seq_disp_outbuf_valid <= 1'b1;
        seq_disp_outbuf <= '{
            tag: TAG_W'(t),
            out_buf: OUT_BUF_W'(ob_queue[0].buffer),
            write: pass && j_abort_cyc[t] < 0
        };
      end
    end

    // host write side
    hif_disp_wr_cmd_ready <= ($urandom_range(99) < 50);
    hif_disp_wr_beat_ready <= ($urandom_range(99) < 70);
    hif_wr_done_valid <= 1'b0;
    if (wr_done_tag.size() >= 2) cov_two_waiting++;
    if (wr_done_at.size() > 0 && wr_done_at[0] <= cyc) begin
      int t = wr_done_tag.pop_front();
      void'(wr_done_at.pop_front());
      hif_wr_done_valid <= 1'b1;
      hif_wr_done <= '{tag: TAG_W'(t), error: 1'b0};
      buf_held[t] = 0;
      finish_job(t);
    end
  endtask

  task automatic finish_test();
    bit ok = 1;
    $display(
        "streams %0d: jobs %0d (%0d lost to reset), converged %0d, failed or discarded %0d, error groups %0d",
        STREAMS, jobs_done, jobs_lost, cov_converged, cov_failed, cov_error);
    $display("most groups of another stream started while one waited %0d", cov_max_passed);
    $display("aborts on the edge of a converged result %0d, before the first load %0d",
             cov_same_edge_abort, cov_abort_before_load);
    $display("cycles with two writes waiting for their done %0d", cov_two_waiting);
    $display(
        "writes %0d, frees %0d, stops %0d (late %0d), done held %0d cycles, both streams waiting %0d cycles",
        cov_writes, cov_free_cmd, cov_stop, cov_stop_race, cov_done_held, cov_both_wait);
    $display("soft groups per core %0d %0d, drained converged %0d, drained at the limit %0d",
             cov_core_groups[0], cov_core_groups[1], cov_soft_drained_conv, cov_soft_drained_limit);
    $display("soft released %0d, soft error groups %0d, soft group waiting %0d cycles",
             cov_soft_released, cov_soft_error, cov_soft_wait);
    $display("drains from decoder 0 %0d, 1 %0d, 2 %0d", cov_drain_sources[0], cov_drain_sources[1],
             cov_drain_sources[2]);
    $display("cycles with every decoder decoding and a drain running %0d, both cores loading %0d",
             cov_all_busy, cov_cores_loading);
    for (int g = 0; g < GEOMS; g++) $display("code %0d: %0d jobs", g, cov_geom[g]);
    for (int p = 0; p < 6; p++) begin
      $display("abort plan %0d: %0d discarded, %0d of them soft", p, cov_plan_discard[p],
               cov_soft_plan_discard[p]);
    end
    for (int s = 0; s < STREAMS; s++) $display("stream %0d: %0d groups", s, cov_stream_grant[s]);
    for (int g = 0; g < GEOMS; g++) if (cov_geom[g] == 0) ok = 0;
    for (int p = PLAN_FILL; p <= PLAN_DONE; p++) begin
      if (cov_plan_discard[p] == 0 || cov_soft_plan_discard[p] == 0) ok = 0;
    end
    for (int s = 0; s < STREAMS; s++) if (cov_stream_grant[s] == 0) ok = 0;
    if (cov_writes == 0 || cov_free_cmd == 0 || cov_error == 0 || cov_done_held == 0) ok = 0;
    if (STREAMS == 2 && cov_both_wait == 0) ok = 0;
    for (int k = 0; k < CORES; k++) if (cov_core_groups[k] == 0) ok = 0;
    if (cov_soft_drained_conv == 0 || cov_soft_drained_limit == 0 || cov_soft_released == 0 ||
        cov_soft_error == 0 || cov_soft_wait == 0) begin
      ok = 0;
    end
    for (int d = 0; d < DECS; d++) if (cov_drain_sources[d] == 0) ok = 0;
    if (CORES == 2 && (cov_all_busy == 0 || cov_cores_loading == 0)) ok = 0;
    // both cores serve soft groups in turn
    if (CORES == 2 && (cov_core_groups[0] * 3 < cov_core_groups[1] ||
                       cov_core_groups[1] * 3 < cov_core_groups[0])) begin
      fail($sformatf(
           "soft groups unbalanced over the cores, %0d and %0d",
           cov_core_groups[0],
           cov_core_groups[1]
           ));
    end
    if (cov_reset_checked == 0 || cov_same_edge_abort == 0 || cov_abort_before_load == 0 ||
        cov_two_waiting == 0) begin
      ok = 0;
    end
    if (!ok) fail("a scenario was not reached");
    if (decode_exp.size() != 0 || check_exp.size() != 0 || ob_queue.size() != 0) begin
      fail("reports or commands left over");
    end
    error_count = errors;
    finished = 1;
  endtask

endmodule
