module grl_disp_env
  import grl_pkg::*;
#(
  parameter int STREAMS = 2,
  parameter int JOBS = 240
) (
  output bit finished,
  output int error_count
);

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
      .STREAMS(STREAMS)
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
    return g_z512[g] ? 512 : 256;
  endfunction

  function automatic int info_bits(int g);
    return (g_cols[g] - g_rows[g]) * g_z(g) - g_shorten[g] * 256;
  endfunction

  // jobs, one decode each, by tag
  bit live[TAGS];
  int j_stream[TAGS];
  int j_geom[TAGS];
  int j_plan[TAGS];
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

  // decoder model
  int hb_state[HDEC_BANKS];
  int hb_tag[HDEC_BANKS];
  bit hb_stopped[HDEC_BANKS];
  int hb_timer[HDEC_BANKS];
  bit done_shown[HDEC_BANKS];
  logic [Z_MAX-1:0] hb_mem[HDEC_BANKS][COLS];
  int decode_queue[$];
  int decoding = -1;
  int decode_timer = 0;
  int done_queue[$];
  int drain_bank = -1;
  int drain_col = 0;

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
    int n = g_shorten[g] * 256 + p;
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
    j_first_col[t] = g_shorten[g] * 256 / g_z(g);
    j_load_next[t] = j_first_col[t];
    j_drain_exp[t] = 0;
    j_write[t] = 0;
    bank_held[t] = 0;
    buf_held[t] = 0;
    j_finished[t] = 0;
    j_chk_next[t] = 0;
    j_fold[t] = '0;
    for (int c = 0; c < COLS; c++) begin
      for (int k = 0; k < Z_MAX / 32; k++) j_cols[t][c][32*k+:32] = $urandom;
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
    col.is_soft = 1'b0;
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
    for (int b = 0; b < HDEC_BANKS; b++) begin
      hb_state[b]   = HB_FREE;
      done_shown[b] = 0;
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
        disp_hif_wr_cmd_valid || disp_hif_wr_beat_valid || disp_seq_tag_busy != '0) begin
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
    for (int b = 0; b < HDEC_BANKS; b++) begin
      hb_state[b]   = HB_FREE;
      done_shown[b] = 0;
    end
    decode_queue.delete();
    done_queue.delete();
    decoding   = -1;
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
    // sampled handshakes of this edge
    bit col_take[2];
    bit load_take = disp_hdec_load_valid && hdec_disp_load_ready;
    bit done_take = hdec_disp_done_valid && disp_hdec_done_ready;
    bit cmd_take = disp_hdec_cmd_valid && hdec_disp_cmd_ready;
    bit drain_take = hdec_disp_drain_valid && disp_hdec_drain_ready;
    bit chk_take = disp_chk_col_valid && chk_disp_col_ready;
    bit ob_take = seq_disp_outbuf_valid && disp_seq_outbuf_ready;
    bit wr_cmd_take = disp_hif_wr_cmd_valid && hif_disp_wr_cmd_ready;
    bit wr_beat_take = disp_hif_wr_beat_valid && hif_disp_wr_beat_ready;
    int waiting = 0;

    for (int s = 0; s < 2; s++) col_take[s] = 0;
    for (int s = 0; s < STREAMS; s++) begin
      col_take[s] = comb_disp_col_valid[s] && disp_comb_col_ready[s];
      if (comb_disp_col_valid[s] && !disp_comb_col_ready[s]) waiting++;
    end
    if (waiting == 2 && hdec_disp_bank_free == '0) cov_both_wait++;

    // streams
    for (int s = 0; s < STREAMS; s++) begin
      if (col_take[s]) begin
        int t = s_tag[s];
        last_progress = cyc;
        if (comb_disp_col[s].first) begin
          bank_held[t] = 1;
          cov_stream_grant[s]++;
          s_waiting[s] = 1;
          s_passed[s]  = 0;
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

    // decoder load port
    if (load_take) begin
      int b = disp_hdec_load.bank;
      int t = disp_hdec_load.tag;
      if (disp_hdec_load.first) begin
        if (hb_state[b] != HB_FREE) fail($sformatf("first column into bank %0d not free", b));
        hb_state[b] = HB_LOADING;
        hb_tag[b] = t;
        hb_stopped[b] = 0;
        for (int c = 0; c < COLS; c++) hb_mem[b][c] = '0;
      end else if (hb_state[b] != HB_LOADING || hb_tag[b] != t) begin
        fail(
            $sformatf(
            "column of tag %0d into bank %0d owned by %0d (state %0d)", t, b, hb_tag[b], hb_state[b]
            ));
      end
      if (!live[t] || disp_hdec_load.col != COL_W'(j_load_next[t]) ||
          disp_hdec_load.hard != j_cols[t][j_load_next[t]] ||
          disp_hdec_load.code.code != CT_CODE_W'(j_geom[t]) ||
          disp_hdec_load.first != (j_load_next[t] == j_first_col[t]) ||
          disp_hdec_load.last != (j_load_next[t] == g_cols[j_geom[t]] - 1)) begin
        fail($sformatf(
             "load column mismatch tag %0d col %0d expected %0d",
             t,
             disp_hdec_load.col,
             j_load_next[t]
             ));
      end
      hb_mem[b][disp_hdec_load.col] = disp_hdec_load.hard;
      // round robin: a waiting stream sees at most two groups of the other start first
      if (disp_hdec_load.first && live[t]) begin
        s_waiting[j_stream[t]] = 0;
        for (int o = 0; o < STREAMS; o++) begin
          if (o != j_stream[t] && s_waiting[o]) begin
            s_passed[o]++;
            if (s_passed[o] > cov_max_passed) cov_max_passed = s_passed[o];
            if (s_passed[o] > 2) fail($sformatf("stream %0d passed over for a bank", o));
          end
        end
      end
      j_load_next[t]++;
      if (disp_hdec_load.last) begin
        hb_state[b] = HB_QUEUED;
        decode_queue.push_back(b);
      end
    end

    // decoder commands
    if (cmd_take) begin
      int b = disp_hdec_cmd.bank;
      int t = hb_tag[b];
      case (disp_hdec_cmd.cmd)
        BANK_CMD_STOP: begin
          cov_stop++;
          if (!(j_error[t] || j_abort_cyc[t] >= 0))
            fail($sformatf("stop for tag %0d never aborted", t));
          case (hb_state[b])
            HB_QUEUED: begin
              int index[$] = decode_queue.find_first_index(x) with (x == b);
              if (index.size() > 0) decode_queue.delete(index[0]);
              hb_stopped[b] = 1;
              hb_state[b]   = HB_DONE;
              done_queue.push_back(b);
            end
            HB_DECODING: begin
              hb_stopped[b] = 1;
              decode_timer  = decode_timer > 2 ? 2 : decode_timer;
            end
            HB_DONE, HB_DONE_TAKEN: cov_stop_race++;
            default: fail($sformatf("stop for bank %0d in state %0d", b, hb_state[b]));
          endcase
        end
        BANK_CMD_RELEASE: begin
          if (hb_state[b] != HB_DONE_TAKEN)
            fail($sformatf("release of bank %0d in state %0d", b, hb_state[b]));
          if (j_drain_exp[t]) fail($sformatf("release of converged tag %0d", t));
          hb_state[b]  = HB_RELEASING;
          hb_timer[b]  = $urandom_range(0, 2);
          bank_held[t] = 0;
          finish_job(t);
        end
        BANK_CMD_DRAIN: begin
          if (hb_state[b] != HB_DONE_TAKEN)
            fail($sformatf("drain of bank %0d in state %0d", b, hb_state[b]));
          if (!j_drain_exp[t]) fail($sformatf("drain of tag %0d that is not to be drained", t));
          if (drain_bank >= 0) fail("second drain while one runs");
          hb_state[b] = HB_DRAINING;
          drain_bank  = b;
          drain_col   = 0;
        end
        default: fail("unknown bank command");
      endcase
    end

    // decode results
    if (done_take) begin
      int b = hdec_disp_done.bank;
      int t = hb_tag[b];
      bit discard = hdec_disp_done.stopped || j_error[t] || aborted_by(t, cyc);
      bit conv = hdec_disp_done.converged && !discard;
      if (j_abort_cyc[t] == cyc && hdec_disp_done.converged) cov_same_edge_abort++;
      last_progress = cyc;
      if (done_queue.size() == 0 || done_queue[0] != b) fail("done taken out of order");
      void'(done_queue.pop_front());
      if (j_error[t] && !hdec_disp_done.stopped)
        fail($sformatf("error group tag %0d was decoded", t));
      if (j_abort_in_fill[t] && !hdec_disp_done.stopped) begin
        fail($sformatf("group of tag %0d aborted while filling was decoded", t));
      end
      if (j_abort_decode_cyc[t] >= 0 && j_done_first_cyc[t] - j_abort_decode_cyc[t] > 30 &&
          !hdec_disp_done.stopped) begin
        fail($sformatf("decode of aborted tag %0d was not stopped", t));
      end
      hb_state[b] = HB_DONE_TAKEN;
      done_shown[b] = 0;
      j_drain_exp[t] = conv;
      if (conv) begin
        buf_held[t] = 1;
        cov_converged++;
      end else begin
        cov_failed++;
        if (discard) cov_plan_discard[j_plan[t]]++;
      end
      if (j_error[t]) cov_error++;
      decode_exp.push_back('{tag: t, converged: conv, discarded: discard,
                           iterations: hdec_disp_done.iterations,
                           initial_weight: hdec_disp_done.initial_weight,
                           final_weight: hdec_disp_done.final_weight, at: cyc});
    end else if (hdec_disp_done_valid) begin
      int t = hb_tag[hdec_disp_done.bank];
      cov_done_held++;
      if (j_plan[t] == PLAN_DONE) request_abort(t);
    end

    // drain to the dispatcher
    if (drain_take) begin
      int b = drain_bank;
      int t = hb_tag[b];
      if (hdec_disp_drain.last) begin
        hb_state[b]  = HB_FREE;
        drain_bank   = -1;
        bank_held[t] = 0;
      end else begin
        if (drain_col == 1 && j_plan[t] == PLAN_DRAIN) request_abort(t);
        drain_col++;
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
            disp_seq_decode.discarded != e.discarded || disp_seq_decode.is_soft ||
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

    // decoder model: bank free flags, serial decode, done and drain
    for (int b = 0; b < HDEC_BANKS; b++) begin
      if (hb_state[b] == HB_RELEASING) begin
        if (hb_timer[b] == 0) hb_state[b] = HB_FREE;
        else hb_timer[b]--;
      end
    end
    if (decoding < 0 && decode_queue.size() > 0) begin
      decoding = decode_queue.pop_front();
      hb_state[decoding] = HB_DECODING;
      decode_timer = $urandom_range(8, 120);
      if (j_plan[hb_tag[decoding]] == PLAN_DECODE) request_abort(hb_tag[decoding]);
    end else if (decoding >= 0) begin
      if (decode_timer == 0) begin
        hb_state[decoding] = HB_DONE;
        done_queue.push_back(decoding);
        decoding = -1;
      end else begin
        decode_timer--;
      end
    end
    for (int b = 0; b < HDEC_BANKS; b++) hdec_disp_bank_free[b] <= (hb_state[b] == HB_FREE);
    hdec_disp_load_ready <= ($urandom_range(99) < 75);
    hdec_disp_cmd_ready  <= ($urandom_range(99) < 60);

    if (done_queue.size() > 0) begin
      int b = done_queue[0];
      int t = hb_tag[b];
      // some aborts meet the result in the cycle it is first offered
      if (j_plan[t] == PLAN_DONE && !done_shown[b] && $urandom_range(1) == 1) request_abort(t);
      if (!done_shown[b]) j_done_first_cyc[t] = cyc;
      done_shown[b] = 1;
      hdec_disp_done_valid <= 1'b1;
      hdec_disp_done <= '{
          bank: HDEC_BANK_W'(b),
          tag: TAG_W'(t),
          converged: j_conv[t] && !hb_stopped[b],
          stopped: hb_stopped[b],
          iterations: ITER_W'(hb_stopped[b] ? 0 : j_iter[t]),
          initial_weight: SYN_WEIGHT_W'(j_iw[t]),
          final_weight: SYN_WEIGHT_W'(j_fw[t])
      };
    end else begin
      hdec_disp_done_valid <= 1'b0;
    end

    if (!(hdec_disp_drain_valid && !disp_hdec_drain_ready)) begin
      hdec_disp_drain_valid <= 1'b0;
      if (drain_bank >= 0 && $urandom_range(
              99
          ) < 80 && !(hdec_disp_drain_valid && hdec_disp_drain.last)) begin
        int b = drain_bank;
        int t = hb_tag[b];
        int g = j_geom[t];
        logic [Z_MAX-1:0] bits = hb_mem[b][drain_col];
        if (drain_col % 3 == 0) bits[(t*7+drain_col)%g_z(g)] ^= 1'b1;
        j_drained[t][drain_col] = bits;
        hdec_disp_drain_valid <= 1'b1;
        hdec_disp_drain <= '{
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
            corrected:
            drain_col
            ==
            g_cols[g]
            - 1 ?
            CORRECTED_W'(j_corr[t])
            :
            CORRECTED_W
            '(
            $urandom
            )
        };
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
      for (int b = 0; b < HDEC_BANKS; b++) begin
        if (hb_tag[b] == t && (hb_state[b] == HB_QUEUED || hb_state[b] == HB_DECODING) &&
            j_abort_decode_cyc[t] < 0) begin
          j_abort_decode_cyc[t] = cyc;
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
    for (int g = 0; g < GEOMS; g++) $display("code %0d: %0d jobs", g, cov_geom[g]);
    for (int p = 0; p < 6; p++) $display("abort plan %0d: %0d discarded", p, cov_plan_discard[p]);
    for (int s = 0; s < STREAMS; s++) $display("stream %0d: %0d groups", s, cov_stream_grant[s]);
    for (int g = 0; g < GEOMS; g++) if (cov_geom[g] == 0) ok = 0;
    for (int p = PLAN_FILL; p <= PLAN_DONE; p++) if (cov_plan_discard[p] == 0) ok = 0;
    for (int s = 0; s < STREAMS; s++) if (cov_stream_grant[s] == 0) ok = 0;
    if (cov_writes == 0 || cov_free_cmd == 0 || cov_error == 0 || cov_done_held == 0) ok = 0;
    if (STREAMS == 2 && cov_both_wait == 0) ok = 0;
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
