// the stimulus is one clocked process with blocking assignments, and its bookkeeping
// integers are wider than the fields they index
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module grl_sdec_tb;
  import grl_pkg::*;

  localparam int unsigned CORE = 1;
  localparam int unsigned CLIENT = CT_CLIENT_SDEC + CORE;
  localparam int unsigned CODES = 8;
  localparam int unsigned PHASE_CASES = 150;
  localparam int unsigned STALL_LIMIT = 20000;
  localparam int unsigned STALLS_MAX = 8;
  localparam int unsigned FAILURES_SHOWN = 20;
  localparam int unsigned CYCLE_TARGET = 1700;
  localparam int unsigned CYCLE_MIN_SPACINGS = 6;

  typedef enum logic [2:0] {
    BANK_IDLE,
    BANK_LOADING,
    BANK_DECODING,
    BANK_DONE,
    BANK_DRAINING,
    BANK_RELEASED
  } bank_state_e;

  // stop phases of the vectors
  localparam int STOP_NONE = 0;
  localparam int STOP_QUEUED = 1;
  localparam int STOP_EARLY = 2;
  localparam int STOP_MID = 3;
  localparam int STOP_LATE = 4;
  localparam int STOP_BOUNDARY = 5;
  localparam int STOP_OFFERED = 6;
  localparam int STOP_REPORTED = 7;
  localparam int RELEASE_ONLY = 8;
  localparam int PHASES = 9;

  logic clk;
  logic rst_n;

  logic disp_sdec_load_valid;
  sdec_load_t disp_sdec_load;
  logic sdec_disp_load_ready;
  logic [SDEC_BANKS-1:0] sdec_disp_bank_free;
  logic sdec_disp_done_valid;
  sdec_done_t sdec_disp_done;
  logic disp_sdec_done_ready;
  logic disp_sdec_cmd_valid;
  sdec_cmd_t disp_sdec_cmd;
  logic sdec_disp_cmd_ready;
  logic sdec_disp_drain_valid;
  drain_col_t sdec_disp_drain;
  logic disp_sdec_drain_ready;
  logic sdec_iter_valid;
  sdec_iter_t sdec_iter;
  logic sdec_ct_load_valid;
  ct_load_req_t sdec_ct_load_req;
  logic ct_sdec_load_ready;
  logic ct_sdec_beat_valid;
  ct_load_beat_t ct_sdec_beat;
  code_rec_t ct_sdec_rec;
  logic ct_sdec_inval_valid;
  logic ct_sdec_inval_bank;

  grl_sdec #(
      .CORE(CORE)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .disp_sdec_load_valid (disp_sdec_load_valid),
      .disp_sdec_load       (disp_sdec_load),
      .sdec_disp_load_ready (sdec_disp_load_ready),
      .sdec_disp_bank_free  (sdec_disp_bank_free),
      .sdec_disp_done_valid (sdec_disp_done_valid),
      .sdec_disp_done       (sdec_disp_done),
      .disp_sdec_done_ready (disp_sdec_done_ready),
      .disp_sdec_cmd_valid  (disp_sdec_cmd_valid),
      .disp_sdec_cmd        (disp_sdec_cmd),
      .sdec_disp_cmd_ready  (sdec_disp_cmd_ready),
      .sdec_disp_drain_valid(sdec_disp_drain_valid),
      .sdec_disp_drain      (sdec_disp_drain),
      .disp_sdec_drain_ready(disp_sdec_drain_ready),
      .sdec_iter_valid      (sdec_iter_valid),
      .sdec_iter            (sdec_iter),
      .sdec_ct_load_valid   (sdec_ct_load_valid),
      .sdec_ct_load_req     (sdec_ct_load_req),
      .ct_sdec_load_ready   (ct_sdec_load_ready),
      .ct_sdec_beat_valid   (ct_sdec_beat_valid),
      .ct_sdec_beat         (ct_sdec_beat),
      .ct_sdec_rec          (ct_sdec_rec),
      .ct_sdec_inval_valid  (ct_sdec_inval_valid),
      .ct_sdec_inval_bank   (ct_sdec_inval_bank)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // run options
  string vector_dir;
  string vector_name;
  string failure_path;
  bit cycle_mode;
  int unsigned seed;
  int unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  // codes
  logic [CT_REC_WORDS-1:0][CT_WORD_W-1:0] code_words[CODES];
  code_rec_t code_rec[CODES];
  int unsigned code_edges[CODES];
  logic [CT_WORD_W-1:0] code_list[CODES][EDGE_MAX];
  string code_name[CODES];

  function automatic int unsigned code_z(int unsigned code);
    return code_rec[code].z512 ? Z_MAX : Z_HALF;
  endfunction

  function automatic int unsigned code_first_col(int unsigned code);
    return (int'(code_rec[code].shorten) * Z_HALF) / code_z(code);
  endfunction

  function automatic logic [Z_MAX-1:0] lane_mask(int unsigned code);
    return (code_z(code) == Z_MAX) ? '1 : {{(Z_MAX - Z_HALF) {1'b0}}, {Z_HALF{1'b1}}};
  endfunction

  // channel hard bits of a column, positions below S excluded
  function automatic logic [Z_MAX-1:0] channel_hard(int unsigned code, int unsigned col,
                                                    logic [Z_MAX-1:0][LLR_W-1:0] llr);
    logic [Z_MAX-1:0] hard;
    int shortened;
    shortened = int'(code_rec[code].shorten) * Z_HALF - int'(col * code_z(code));
    for (int j = 0; j < Z_MAX; j++) hard[j] = llr[j][LLR_W-1] && j >= shortened;
    return hard & lane_mask(code);
  endfunction

  `include "grl_sdec_tb_vectors.svh"

  // failures
  int failures;
  int failure_fd;

  task automatic fail(int unsigned case_index, string what, int expected, int seen);
    string line;
    line = $sformatf(
        "seed %0d case %0d code %s: %s expected %0d seen %0d",
        seed,
        case_index,
        case_index < case_count ? code_name[case_code[case_index]] : "-",
        what,
        expected,
        seen
    );
    failures++;
    if (failures <= FAILURES_SHOWN) $display("%t ERROR %s", $time, line);
    if (failure_fd != 0) $fdisplay(failure_fd, "%s", line);
  endtask

  // code table banks: slot s of table bank t holds code (s + rotation[t]) mod CODES
  int unsigned ct_rotation[CT_BANKS];
  bit ct_phase_bank;
  bit ct_inval_done;
  int unsigned ct_bank_users[CT_BANKS];

  function automatic int unsigned slot_of(bit table_bank, int unsigned code);
    return (code + CODES - ct_rotation[table_bank]) % CODES;
  endfunction

  // per decoder bank
  bank_state_e bank_state[SDEC_BANKS];
  int unsigned bank_case[SDEC_BANKS];
  int unsigned bank_col[SDEC_BANKS];
  bit bank_table[SDEC_BANKS];
  int unsigned bank_accepted[SDEC_BANKS];
  int unsigned bank_iter_seen[SDEC_BANKS];
  int unsigned bank_last_iter[SDEC_BANKS];
  int bank_stop_due[SDEC_BANKS];
  bit bank_stop_sent[SDEC_BANKS];
  bit bank_stop_taken[SDEC_BANKS];
  bit bank_stop_queued[SDEC_BANKS];
  int unsigned bank_stop_cycle[SDEC_BANKS];
  int unsigned bank_stop_seen[SDEC_BANKS];
  bit bank_hold_done[SDEC_BANKS];
  int unsigned bank_hold_until[SDEC_BANKS];
  bit bank_stop_first[SDEC_BANKS];
  bit bank_compare[SDEC_BANKS];
  int unsigned bank_hard_count[SDEC_BANKS];

  // decode order, banks in the order of their last load column
  int unsigned order_q[$];

  // stimulus state
  int unsigned next_case;
  int unsigned cases_finished;
  int unsigned cycle;
  int unsigned last_progress;
  int unsigned load_turn;
  bit gather;
  bit reset_pending;
  bit reset_done;
  bit after_reset;
  int unsigned abandoned_count;
  bit start_now;
  int unsigned reset_edges;
  int unsigned stall_count;
  bit stale_pending;
  bit stale_hold;
  int unsigned stale_case;
  int unsigned stale_count;
  bit cmd_pending;
  bit drain_busy;
  int unsigned drain_bank;
  bit drain_active;
  int unsigned drain_col;
  bit cmd_queue_valid[SDEC_BANKS];
  bank_cmd_e cmd_queue[SDEC_BANKS];
  int unsigned compared_count;
  int unsigned iterations_compared;
  int unsigned drained_count;
  int unsigned released_count;
  int unsigned release_only_count;
  int unsigned interleaved_count;
  int unsigned reload_count;
  int unsigned inval_count;
  int unsigned done_cycles[$];
  int unsigned stop_sent_count[PHASES];
  int unsigned stop_hit_count[PHASES];
  int unsigned stop_queued_count;
  int unsigned stop_latency_sum;
  int unsigned stop_latency_max;
  int unsigned load_columns;
  int unsigned load_refused;
  int unsigned period_sum[CODES];
  int unsigned period_count[CODES];
  int unsigned period_min[CODES];
  int unsigned period_last[CODES];

  // handshake payloads of the previous cycle, for the stability rule
  bit done_held;
  sdec_done_t done_before;
  bit drain_held;
  drain_col_t drain_before;
  bit ct_req_held;
  ct_load_req_t ct_req_before;

  // code table server
  bit ct_busy;
  int unsigned ct_wait;
  int unsigned ct_code;
  int unsigned ct_index;
  int unsigned ct_client;

  `include "grl_sdec_tb_check.svh"

  // ready and valid pacing
  function automatic bit pace(int unsigned percent);
    return cycle_mode ? 1'b1 : chance(percent);
  endfunction

  `include "grl_sdec_tb_drive.svh"

  task automatic abandon_in_flight();
    for (int b = 0; b < SDEC_BANKS; b++) begin
      if (bank_state[b] != BANK_IDLE && bank_state[b] != BANK_RELEASED) begin
        finish_case(b);
        abandoned_count++;
      end
      bank_state[b] = BANK_IDLE;
      bank_hold_done[b] = 1'b0;
      cmd_queue_valid[b] = 1'b0;
    end
    order_q.delete();
    cmd_pending = 1'b0;
    drain_busy = 1'b0;
    drain_active = 1'b0;
    ct_busy = 1'b0;
    gather = 1'b0;
    done_held = 1'b0;
    drain_held = 1'b0;
    ct_req_held = 1'b0;
    after_reset = 1'b1;
    reset_pending = 1'b0;
  endtask

  task automatic report();
    string phase_names[PHASES] = '{
        "none",
        "queued",
        "early",
        "mid",
        "late",
        "boundary",
        "offered",
        "reported",
        "release"
    };
    if (cycle_mode) begin
      int unsigned total;
      int unsigned worst;
      int unsigned spacings;
      total = 0;
      worst = 0;
      spacings = 0;
      for (int i = 2; i < done_cycles.size(); i++) begin
        total += done_cycles[i] - done_cycles[i-1];
        spacings++;
        if (done_cycles[i] - done_cycles[i-1] > worst) worst = done_cycles[i] - done_cycles[i-1];
      end
      if (spacings >= CYCLE_MIN_SPACINGS) begin
        $display("sdec-cycles: %0d cycles per codeword", total / spacings);
        $display(
            "%0d default codewords at 5 iterations, spacing of done reports from the third on, worst %0d, requirement %0d",
            spacings, worst, CYCLE_TARGET);
        $display(
            "iteration length %0d cycles (mean of %0d), load columns not taken at once %0d of %0d",
            period_count[0] ? period_sum[0] / period_count[0] : 0, period_count[0], load_refused,
            load_columns);
        if (total / spacings > CYCLE_TARGET) begin
          $display("ERROR cycles per codeword above %0d", CYCLE_TARGET);
          failures++;
        end
      end else begin
        $display("ERROR too few codewords measured");
        failures++;
      end
    end else begin
      $display(
          "stop phase: stops sent, results stopped (the rest were ignored or met the natural end)");
      for (int p = 1; p < RELEASE_ONLY; p++)
      $display("  %-8s %4d %4d", phase_names[p], stop_sent_count[p], stop_hit_count[p]);
      $display("  results released without a stop: %0d", release_only_count);
      $display("  stops that found the bank queued: %0d", stop_queued_count);
      $display("  cycles from a stop taken to its stopped result: mean %0d, most %0d",
               stop_latency_sum / (stop_hit_count.sum() > 0 ? stop_hit_count.sum() : 1),
               stop_latency_max);
      $display("cycles per iteration, mean and least, by code:");
      for (int c = 0; c < CODES; c++)
      $display(
          "  %-13s %5d %5d  (%0d edges, %0d samples)",
          code_name[c],
          period_count[c] ? period_sum[c] / period_count[c] : 0,
          period_min[c],
          code_edges[c],
          period_count[c]
      );
      $display("load columns not taken at once %0d of %0d", load_refused, load_columns);
    end
    $display(
        "%0d codewords in %0d cycles: %0d drained, %0d released, %0d cut by reset, %0d watchdog resets, %0d interleaved loads, %0d code loads, %0d invalidations (%0d of a slot just used)",
        cases_finished, cycle, drained_count, released_count, abandoned_count, stall_count,
        interleaved_count, reload_count, inval_count, stale_count);
    $display("sdec: %0d codewords compared, %0d iterations compared, %0d failures", compared_count,
             iterations_compared, failures);
    if (failure_fd != 0) $fclose(failure_fd);
    if (failures != 0) begin
      $display("FAIL %0d mismatches", failures);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/model/sdec/vectors";
    if (!$value$plusargs("cases=%s", vector_name)) vector_name = "cases.txt";
    if (!$value$plusargs("failures=%s", failure_path)) failure_path = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    cycle_mode = $test$plusargs("cycles");
    rng_state  = seed * 32'h9E3779B9 + 1;
    failure_fd = failure_path != "" ? $fopen(failure_path, "w") : 0;
    read_vectors();
    $display("%0d codewords loaded from %s/%s", case_count, vector_dir, vector_name);
    for (int b = 0; b < SDEC_BANKS; b++) bank_state[b] = BANK_IDLE;
    ct_rotation[0] = 0;
    ct_rotation[1] = 1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    forever begin
      wait (reset_pending);
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      wait (!reset_pending);
    end
  end

endmodule
