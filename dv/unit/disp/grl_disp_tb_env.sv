module grl_disp_tb_env
  import grl_pkg::*;
#(
    parameter int STREAMS = 2,
    parameter int JOBS = 240
) (
    output bit finished,
    output int error_count
);

  localparam int CORES = STREAMS;
  localparam int DECODERS = 1 + CORES;
  localparam int COLUMNS = NB_MAX;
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
  localparam int BANK_FREE = 0;
  localparam int BANK_LOADING = 1;
  localparam int BANK_QUEUED = 2;
  localparam int BANK_DECODING = 3;
  localparam int BANK_DONE = 4;
  localparam int BANK_DONE_TAKEN = 5;
  localparam int BANK_DRAINING = 6;
  localparam int BANK_RELEASING = 7;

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
  bit geom_z512[GEOMS] = '{1, 1, 1, 0, 0, 1};
  int geom_columns[GEOMS] = '{72, 72, 16, 40, 40, 80};
  int geom_rows[GEOMS] = '{8, 8, 4, 4, 4, 4};
  int geom_shorten[GEOMS] = '{0, 1, 3, 0, 3, 0};

  function automatic int geom_z(int g);
    return geom_z512[g] ? Z_MAX : Z_HALF;
  endfunction

  function automatic int info_bits(int g);
    return (geom_columns[g] - geom_rows[g]) * geom_z(g) - geom_shorten[g] * Z_HALF;
  endfunction

  // jobs, one decode each, by tag
  bit live[TAGS];
  int job_stream[TAGS];
  int job_geom[TAGS];
  int job_plan[TAGS];
  bit job_soft[TAGS];
  bit job_error[TAGS];
  longint job_abort_cycle[TAGS];
  bit job_abort_request[TAGS];
  bit job_early_abort[TAGS];
  bit job_abort_in_fill[TAGS];
  longint job_abort_decode_cycle[TAGS];
  longint job_done_first_cycle[TAGS];
  bit job_converged[TAGS];
  int job_iterations[TAGS];
  int job_initial_weight[TAGS];
  int job_final_weight[TAGS];
  int job_corrected[TAGS];
  int job_first_column[TAGS];
  int job_load_next[TAGS];
  bit job_drain_expected[TAGS];
  bit job_write[TAGS];
  bit bank_held[TAGS];
  bit buffer_held[TAGS];
  bit job_finished[TAGS];
  int job_finish_wait[TAGS];
  int job_free_delay[TAGS];
  logic [Z_MAX-1:0] job_columns[TAGS][COLUMNS];
  logic [Z_MAX-1:0][LLR_W-1:0] job_llr[TAGS][COLUMNS];
  logic [Z_MAX-1:0] job_drained[TAGS][COLUMNS];
  int job_check_next[TAGS];
  logic [15:0] job_fold[TAGS];

  longint cycle = 0;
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

  task automatic fail(string message);
    $display("ERROR streams %0d cycle %0d: %s", STREAMS, cycle, message);
    errors++;
    error_count = errors;
    if (errors > 20) begin
      $display("FAIL test-disp");
      $fatal(1, "too many errors");
    end
  endtask

  // stream drivers
  int stream_tag[2];
  int stream_column[2];
  bit stream_busy[2];
  int stream_gap[2];
  bit stream_waiting[2];
  int stream_passed[2];
  int cov_max_passed = 0;

  // sequencer side
  typedef struct {
    int tag;
    int buffer;
    bit write;
    longint at;
  } outbuf_cmd_s;
  outbuf_cmd_s outbuf_queue[$];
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
  } decode_expected_s;
  decode_expected_s decode_expected[$];

  typedef struct {
    int tag;
    bit syn_zero;
    bit crc_ok;
    int weight;
    int corrected;
    longint at;
  } check_expected_s;
  check_expected_s check_expected[$];

  // decoder models, the hard decoder then the soft cores
  int bank_state[DECODERS][HDEC_BANKS];
  int bank_tag[DECODERS][HDEC_BANKS];
  bit bank_stopped[DECODERS][HDEC_BANKS];
  int bank_timer[DECODERS][HDEC_BANKS];
  bit done_shown[DECODERS][HDEC_BANKS];
  logic [Z_MAX-1:0] bank_memory[DECODERS][HDEC_BANKS][COLUMNS];
  int decode_queue[DECODERS][$];
  int decoding[DECODERS];
  int decode_timer[DECODERS];
  int done_queue[DECODERS][$];
  int drain_decoder = -1;
  int drain_bank = -1;
  int drain_col = 0;
  bit stream_wait_soft[2];

  // checker model
  int verdict_tag[$];
  longint verdict_at[$];

  // host write model
  int write_tag = -1;
  int write_beats_left = 0;
  int write_beat_index = 0;
  int write_done_tag[$];
  longint write_done_at[$];

  `include "grl_disp_tb_jobs.svh"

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
    for (int d = 0; d < DECODERS; d++) begin
      decoding[d] = -1;
      decode_timer[d] = 0;
      for (int b = 0; b < HDEC_BANKS; b++) begin
        bank_state[d][b] = BANK_FREE;
        done_shown[d][b] = 0;
      end
    end
    for (int s = 0; s < 2; s++) begin
      stream_busy[s] = 0;
      stream_gap[s]  = 0;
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
      cycle++;
      last_progress = cycle;
      check_reset_outputs();
      reset_left--;
      if (reset_left == 0) begin
        // leave reset with a real first column already offered
        rst_n <= 1'b1;
        comb_disp_col_valid <= '0;
        for (int s = 0; s < STREAMS; s++) begin
          start_job(s);
          if (stream_busy[s]) begin
            comb_disp_col_valid[s] <= 1'b1;
            comb_disp_col[s] <= stream_col(s);
          end
        end
      end
    end else if (rst_n) begin
      cycle++;
      check_held();
      sample_and_model();
      if (jobs_started >= JOBS * STREAMS && live_count() == 0) begin
        finish_test();
      end
      if (cycle - last_progress > WATCHDOG) begin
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

  `include "grl_disp_tb_check.svh"

  `include "grl_disp_tb_drive.svh"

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
    for (int d = 0; d < DECODERS; d++) if (cov_drain_sources[d] == 0) ok = 0;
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
    if (decode_expected.size() != 0 || check_expected.size() != 0 || outbuf_queue.size() != 0) begin
      fail("reports or commands left over");
    end
    error_count = errors;
    finished = 1;
  endtask

endmodule
