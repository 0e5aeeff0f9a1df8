// The stimulus runs as one clocked process whose bookkeeping is updated in
// order with blocking assignments, and bookkeeping integers are wider than
// the fields they index.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module tb_grl_sdec;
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
  string code_name[CODES] = '{
      "default",
      "z256",
      "shortened",
      "limits",
      "sdec_conflict",
      "default_l5",
      "z256_offsets",
      "shortened_l0"
  };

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

  // cases
  int unsigned case_count;
  int unsigned case_code[$];
  int case_stop[$];
  int unsigned case_stop_after[$];
  bit case_converged[$];
  int unsigned case_iterations[$];
  int unsigned case_wfinal[$];
  int unsigned case_corrected[$];
  int unsigned case_summaries[$];
  int unsigned case_sum_base[$];
  int unsigned sum_check[$];
  int unsigned sum_change[$];
  int unsigned case_llr_base[$];
  logic [Z_MAX-1:0][LLR_W-1:0] llr_mem[$];
  int unsigned case_x_base[$];
  logic [Z_MAX-1:0] x_mem[$];

  task automatic read_vectors();
    int fd;
    int count;
    int value;
    string token;
    logic [Z_MAX-1:0] column;
    logic [Z_MAX-1:0][LLR_W-1:0] llr;
    logic [CT_WORD_W-1:0] word;

    fd = $fopen({vector_dir, "/codes.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/codes.txt", vector_dir);
    if ($fscanf(fd, "%d", count) != 1 || count != CODES)
      $fatal(1, "codes.txt holds %0d codes", count);
    for (int c = 0; c < CODES; c++) begin
      for (int w = 0; w < CT_REC_WORDS; w++) begin
        if ($fscanf(fd, "%h", word) != 1) $fatal(1, "code %0d record", c);
        code_words[c][w] = word;
      end
      if ($fscanf(fd, "%d", value) != 1) $fatal(1, "code %0d edge count", c);
      code_edges[c] = value;
      for (int e = 0; e < value; e++) begin
        if ($fscanf(fd, "%h", word) != 1) $fatal(1, "code %0d edge %0d", c, e);
        code_list[c][e] = word;
      end
      code_rec[c] = rec_decode(code_words[c]);
    end
    $fclose(fd);

    fd = $fopen({vector_dir, "/", vector_name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", vector_dir, vector_name);
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "case count");
    case_count = count;
    for (int i = 0; i < count; i++) begin
      int code, stop, after, conv, iters, wf, corr, sums, check, change;
      if ($fscanf(
              fd,
              "%s %d %d %d %d %d %d %d %d",
              token,
              code,
              stop,
              after,
              conv,
              iters,
              wf,
              corr,
              sums
          ) != 9 || token != "C" || code < 0 || code >= CODES)
        $fatal(1, "case %0d header", i);
      case_code.push_back(code);
      case_stop.push_back(stop);
      case_stop_after.push_back(after);
      case_converged.push_back(conv != 0);
      case_iterations.push_back(iters);
      case_wfinal.push_back(wf);
      case_corrected.push_back(corr);
      case_summaries.push_back(sums);
      if ($fscanf(fd, "%s", token) != 1 || token != "S") $fatal(1, "case %0d summaries", i);
      case_sum_base.push_back(sum_check.size());
      for (int s = 0; s < sums; s++) begin
        if ($fscanf(fd, "%d %d", check, change) != 2) $fatal(1, "case %0d summary %0d", i, s);
        sum_check.push_back(check);
        sum_change.push_back(change);
      end
      case_llr_base.push_back(llr_mem.size());
      for (int c = code_first_col(code); c < int'(code_rec[code].n_cols); c++) begin
        if ($fscanf(fd, "%s %h", token, llr) != 2 || token != "L")
          $fatal(1, "case %0d column %0d", i, c);
        llr_mem.push_back(llr);
      end
      case_x_base.push_back(x_mem.size());
      for (int c = 0; c < int'(code_rec[code].n_cols); c++) begin
        if ($fscanf(fd, "%s %h", token, column) != 2 || token != "X")
          $fatal(1, "case %0d decision %0d", i, c);
        x_mem.push_back(column);
      end
    end
    $fclose(fd);
  endtask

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

  function automatic int unsigned summary_check(int unsigned ci, int unsigned i);
    return sum_check[case_sum_base[ci]+i];
  endfunction

  task automatic check_done(int unsigned bank, sdec_done_t done);
    int unsigned ci;
    int phase;
    ci = bank_case[bank];
    phase = case_stop[ci];
    bank_compare[bank] = 1'b0;
    if (done.tag != TAG_W'(ci)) fail(ci, "done tag", int'(ci % TAGS), int'(done.tag));
    if (done.stopped) begin
      stop_hit_count[phase]++;
      stop_latency_sum += cycle - bank_stop_cycle[bank];
      if (cycle - bank_stop_cycle[bank] > stop_latency_max)
        stop_latency_max = cycle - bank_stop_cycle[bank];
      if (!bank_stop_taken[bank] || phase == STOP_OFFERED || phase == STOP_REPORTED)
        fail(ci, "stopped without a stop that can take effect", 0, 1);
      if (done.converged) fail(ci, "converged with stopped", 0, 1);
      if (int'(done.iterations) >= int'(case_iterations[ci]))
        fail(ci, "stopped at or after the natural end, iterations", int'(case_iterations[ci]) - 1,
             int'(done.iterations));
      else if (int'(done.final_weight) != (done.iterations == 0 ? 0 : int'(summary_check(
              ci, int'(done.iterations) - 1
          ))))
        fail(ci, $sformatf("stopped final weight after %0d iterations", done.iterations),
             done.iterations == 0 ? 0 : int'(summary_check(ci, int'(done.iterations) - 1)),
             int'(done.final_weight));
      if (bank_iter_seen[bank] != int'(done.iterations))
        fail(ci, "summaries before a stopped done", int'(done.iterations),
             int'(bank_iter_seen[bank]));
      if (bank_stop_queued[bank] && done.iterations != 0)
        fail(ci, "iterations after a stop while queued", 0, int'(done.iterations));
      // with k summaries out when the stop is taken, at most iteration k + 2 can be under way
      if (int'(done.iterations) > int'(bank_stop_seen[bank]) + 2)
        fail(ci, "iterations after a stop", int'(bank_stop_seen[bank]) + 2, int'(done.iterations));
      return;
    end
    if (bank_stop_queued[bank]) fail(ci, "stop while queued ignored", 1, 0);
    if (bank_stop_taken[bank] && phase != STOP_OFFERED &&
        int'(bank_stop_seen[bank]) + 2 < int'(case_iterations[ci]))
      fail(ci, $sformatf("stop taken after %0d summaries ignored", bank_stop_seen[bank]), 1, 0);
    bank_compare[bank] = 1'b1;
    compared_count++;
    if (done.converged != case_converged[ci])
      fail(ci, "converged", int'(case_converged[ci]), int'(done.converged));
    if (int'(done.iterations) != int'(case_iterations[ci]))
      fail(ci, "iterations", int'(case_iterations[ci]), int'(done.iterations));
    if (int'(done.final_weight) != int'(case_wfinal[ci]))
      fail(ci, "final weight", int'(case_wfinal[ci]), int'(done.final_weight));
    if (bank_iter_seen[bank] != case_summaries[ci])
      fail(ci, "summaries before done", int'(case_summaries[ci]), int'(bank_iter_seen[bank]));
  endtask

  task automatic check_iter(sdec_iter_t report);
    int unsigned bank;
    int unsigned ci;
    int unsigned i;
    int unsigned code;
    bank = int'(report.bank);
    ci   = bank_case[bank];
    if (bank_state[bank] != BANK_DECODING) begin
      fail(ci, $sformatf("summary on bank %0d in state %0d", bank, bank_state[bank]), 0, 1);
      return;
    end
    if (order_q.size() == 0 || order_q[0] != bank)
      fail(ci, "summary of a bank that is not first in load order", 0, 1);
    i = bank_iter_seen[bank];
    if (report.tag != TAG_W'(ci)) fail(ci, "summary tag", int'(ci % TAGS), int'(report.tag));
    if (int'(report.iteration) != int'(i + 1))
      fail(ci, "iteration number of summary", int'(i + 1), int'(report.iteration));
    else if (i >= case_summaries[ci])
      fail(ci, "extra summary", int'(case_summaries[ci]), int'(i + 1));
    else begin
      iterations_compared++;
      if (int'(report.check_weight) != int'(sum_check[case_sum_base[ci]+i]))
        fail(ci, $sformatf("C of iteration %0d", i + 1), int'(sum_check[case_sum_base[ci]+i]),
             int'(report.check_weight));
      if (int'(report.sign_changes) != int'(sum_change[case_sum_base[ci]+i]))
        fail(ci, $sformatf("D of iteration %0d", i + 1), int'(sum_change[case_sum_base[ci]+i]),
             int'(report.sign_changes));
    end

    // iteration length per code, and stops timed from this summary
    code = case_code[ci];
    if (i > 0) begin
      int unsigned period;
      period = cycle - bank_last_iter[bank];
      period_sum[code] += period;
      period_count[code]++;
      period_last[code] = period;
      if (period_min[code] == 0 || period < period_min[code]) period_min[code] = period;
    end
    if (!bank_stop_sent[bank] && bank_stop_due[bank] < 0 && i + 1 == case_stop_after[ci]) begin
      int unsigned period;
      int unsigned delay;
      period = (i > 0) ? cycle - bank_last_iter[bank] : period_last[code];
      unique case (case_stop[ci])
        STOP_EARLY: delay = period * 15 / 100;
        STOP_MID: delay = period / 2;
        STOP_LATE: delay = period * 85 / 100;
        STOP_BOUNDARY: begin
          int unsigned early;
          early = rand32() % 6;
          delay = chance(50) ? rand32() % 3 : (period > early ? period - early : 0);
        end
        default: delay = 0;
      endcase
      if (case_stop[ci] >= STOP_EARLY && case_stop[ci] <= STOP_BOUNDARY)
        bank_stop_due[bank] = int'(cycle + delay);
    end
    bank_last_iter[bank] = cycle;
    bank_iter_seen[bank]++;
    last_progress = cycle;
  endtask

  task automatic check_drain(drain_col_t beat);
    int unsigned ci;
    int unsigned code;
    int unsigned first;
    logic [Z_MAX-1:0] mask;
    logic [Z_MAX-1:0] expected;
    logic [Z_MAX-1:0] hard;
    ci = bank_case[drain_bank];
    code = case_code[ci];
    first = code_first_col(code);
    mask = lane_mask(code);
    if (!drain_active) begin
      if (!beat.first || beat.col != 0) fail(ci, "first drained column", 0, int'(beat.col));
      drain_col = 0;
      drain_active = 1'b1;
      bank_hard_count[drain_bank] = 0;
    end else if (beat.first) begin
      fail(ci, "first flag inside a drain", 0, 1);
    end
    if (beat.col != COL_W'(drain_col))
      fail(ci, "drained column order", int'(drain_col), int'(beat.col));
    if (beat.tag != TAG_W'(ci)) fail(ci, "drain tag", int'(ci % TAGS), int'(beat.tag));
    if (beat.code.bank != bank_table[drain_bank] || beat.code.code != CT_CODE_W'(slot_of(
            bank_table[drain_bank], code
        )))
      fail(ci, "drain code reference", int'(slot_of(bank_table[drain_bank], code)),
           int'(beat.code.code));
    if (beat.geom.z512 != code_rec[code].z512 || beat.geom.n_cols != code_rec[code].n_cols ||
        beat.geom.m_rows != code_rec[code].m_rows || beat.geom.shorten != code_rec[code].shorten)
      fail(ci, "drain geometry", 0, 1);

    // decisions, and the count of those that differ from the channel
    if (drain_col < first) hard = '0;
    else hard = channel_hard(code, drain_col, llr_mem[case_llr_base[ci]+drain_col-first]);
    bank_hard_count[drain_bank] += $countones((beat.bits ^ hard) & mask);
    if ((beat.bits & ~mask) != '0)
      fail(ci, $sformatf("lanes at or above Z set in column %0d", drain_col), 0, $countones(
           beat.bits & ~mask));
    if (drain_col * code_z(code) < int'(code_rec[code].shorten) * Z_HALF) begin
      logic [Z_MAX-1:0] pinned;
      for (int j = 0; j < Z_MAX; j++)
      pinned[j] = drain_col * code_z(code) + j < int'(code_rec[code].shorten) * Z_HALF;
      if ((beat.bits & pinned) != '0)
        fail(ci, $sformatf("positions below S set in column %0d", drain_col), 0, $countones(
             beat.bits & pinned));
    end
    if (bank_compare[drain_bank]) begin
      expected = x_mem[case_x_base[ci]+drain_col];
      if (((beat.bits ^ expected) & mask) != '0) begin
        logic [Z_MAX-1:0] wrong;
        int lane;
        wrong = (beat.bits ^ expected) & mask;
        lane  = -1;
        for (int j = Z_MAX - 1; j >= 0; j--) if (wrong[j]) lane = j;
        fail(ci, $sformatf(
             "decisions in column %0d (first lane %0d, wrong lanes counted)", drain_col, lane), 0,
             $countones(wrong));
      end
    end
    if (beat.last != (drain_col == int'(code_rec[code].n_cols) - 1))
      fail(ci, $sformatf("last flag at column %0d", drain_col),
           int'(drain_col == int'(code_rec[code].n_cols) - 1), int'(beat.last));
    if (beat.last) begin
      if (bank_compare[drain_bank] && beat.corrected != CORRECTED_W'(case_corrected[ci]))
        fail(ci, "corrected count", int'(case_corrected[ci]), int'(beat.corrected));
      if (beat.corrected != CORRECTED_W'(bank_hard_count[drain_bank]))
        fail(ci, "corrected count against the drained decisions", int'(bank_hard_count[drain_bank]),
             int'(beat.corrected));
      drain_active = 1'b0;
      drain_busy = 1'b0;
      bank_state[drain_bank] = BANK_RELEASED;
      drained_count++;
      finish_case(drain_bank);
    end
    drain_col++;
  endtask

  task automatic finish_case(int unsigned bank);
    ct_bank_users[bank_table[bank]]--;
    cases_finished++;
    last_progress = cycle;
  endtask

  task automatic remove_order(int unsigned bank);
    for (int i = 0; i < order_q.size(); i++) begin
      if (order_q[i] == bank) begin
        order_q.delete(i);
        break;
      end
    end
  endtask

  // ready and valid pacing
  function automatic bit pace(int unsigned percent);
    return cycle_mode ? 1'b1 : chance(percent);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      disp_sdec_load <= '0;
      disp_sdec_cmd <= '0;
      ct_sdec_beat <= '0;
      ct_sdec_rec <= '0;
      ct_sdec_inval_bank <= 1'b0;
      disp_sdec_load_valid <= 1'b0;
      disp_sdec_done_ready <= 1'b0;
      disp_sdec_cmd_valid <= 1'b0;
      disp_sdec_drain_ready <= 1'b0;
      ct_sdec_load_ready <= 1'b0;
      ct_sdec_beat_valid <= 1'b0;
      ct_sdec_inval_valid <= 1'b0;
      // the first edge of the reset held from time zero may still see flops before their reset
      reset_edges++;
      if ((cycle != 0 || reset_edges > 1) && (sdec_disp_load_ready || sdec_disp_cmd_ready ||
          sdec_disp_done_valid || sdec_disp_drain_valid || sdec_iter_valid || sdec_ct_load_valid)) begin
        $display("%t ERROR handshake active in reset", $time);
        failures++;
      end
      if (reset_pending) abandon_in_flight();
    end else begin
      cycle++;

      // payloads held while not taken
      if (done_held && sdec_disp_done_valid && sdec_disp_done != done_before)
        fail(bank_case[done_before.bank], "done changed while offered", 0, 1);
      if (done_held && !sdec_disp_done_valid)
        fail(bank_case[done_before.bank], "done withdrawn", 1, 0);
      if (drain_held && (!sdec_disp_drain_valid || sdec_disp_drain != drain_before))
        fail(bank_case[drain_bank], "drain column changed while offered", 0, 1);
      if (ct_req_held && (!sdec_ct_load_valid || sdec_ct_load_req != ct_req_before))
        fail(0, "code load request changed while offered", 0, 1);
      done_held = sdec_disp_done_valid && !disp_sdec_done_ready;
      done_before = sdec_disp_done;
      drain_held = sdec_disp_drain_valid && !disp_sdec_drain_ready;
      drain_before = sdec_disp_drain;
      ct_req_held = sdec_ct_load_valid && !ct_sdec_load_ready;
      ct_req_before = sdec_ct_load_req;

      // both banks free after reset, and banks in use never shown free
      if (after_reset && !(&sdec_disp_bank_free)) begin
        fail(next_case, "banks free in the first cycle after reset", 3, int'(sdec_disp_bank_free));
        after_reset = 1'b0;
      end
      for (int b = 0; b < SDEC_BANKS; b++) begin
        if (sdec_disp_bank_free[b] && (bank_state[b] == BANK_DECODING || bank_state[b] == BANK_DONE ||
            bank_state[b] == BANK_DRAINING || (bank_state[b] == BANK_LOADING && bank_accepted[b] > 1)))
          fail(bank_case[b], $sformatf("bank %0d free in state %0d", b, bank_state[b]), 0, 1);
      end

      // iteration summaries
      if (sdec_iter_valid) check_iter(sdec_iter);

      // done results
      if (sdec_disp_done_valid && disp_sdec_done_ready) begin
        int unsigned b;
        b = int'(sdec_disp_done.bank);
        if (bank_state[b] != BANK_DECODING) begin
          fail(bank_case[b], $sformatf("done on bank %0d in state %0d", b, bank_state[b]), 0, 1);
        end else begin
          if (!sdec_disp_done.stopped && (order_q.size() == 0 || order_q[0] != b))
            fail(bank_case[b], "done out of load order", 0, 1);
          remove_order(b);
          check_done(b, sdec_disp_done);
          done_cycles.push_back(cycle);
          bank_state[b] = BANK_DONE;
          cmd_queue_valid[b] = 1'b1;
          cmd_queue[b] = sdec_disp_done.stopped || case_stop[bank_case[b]] == RELEASE_ONLY ?
              BANK_CMD_RELEASE : BANK_CMD_DRAIN;
          bank_stop_first[b] = case_stop[bank_case[b]] == STOP_REPORTED;
          bank_hold_done[b] = 1'b0;
          last_progress = cycle;
        end
      end

      // drained columns
      if (sdec_disp_drain_valid && disp_sdec_drain_ready) begin
        if (!drain_busy || bank_state[drain_bank] != BANK_DRAINING)
          fail(0, "drain column without a drain command", 0, 1);
        else check_drain(sdec_disp_drain);
      end

      // commands
      if (disp_sdec_cmd_valid && sdec_disp_cmd_ready) begin
        int unsigned b;
        b = int'(disp_sdec_cmd.bank);
        disp_sdec_cmd_valid <= 1'b0;
        cmd_pending = 1'b0;
        unique case (disp_sdec_cmd.cmd)
          BANK_CMD_DRAIN: begin
            bank_state[b] = BANK_DRAINING;
            drain_bank = b;
            drain_active = 1'b0;
          end
          BANK_CMD_RELEASE: begin
            bank_state[b] = BANK_RELEASED;
            released_count++;
            if (case_stop[bank_case[b]] == RELEASE_ONLY) release_only_count++;
            finish_case(b);
          end
          default: begin
            if (bank_state[b] == BANK_DECODING) begin
              bank_stop_taken[b] = 1'b1;
              bank_stop_cycle[b] = cycle;
              bank_stop_seen[b] = bank_iter_seen[b];
              // the bank is queued when an earlier load still decodes
              bank_stop_queued[b] = order_q.size() > 1 && order_q[0] != b &&
                  !(sdec_disp_done_valid && sdec_disp_done.bank == SDEC_BANK_W'(order_q[0]));
              if (bank_stop_queued[b]) stop_queued_count++;
              bank_hold_until[b] = cycle + 2 + rand32() % 10;
            end
          end
        endcase
      end

      // released banks come back once the core shows them free
      for (int b = 0; b < SDEC_BANKS; b++) begin
        if (bank_state[b] == BANK_RELEASED && sdec_disp_bank_free[b]) bank_state[b] = BANK_IDLE;
      end

      // load columns
      if (disp_sdec_load_valid && !sdec_disp_load_ready) load_refused++;
      if (disp_sdec_load_valid && sdec_disp_load_ready) begin
        int unsigned b;
        b = int'(disp_sdec_load.bank);
        disp_sdec_load_valid <= 1'b0;
        bank_accepted[b]++;
        load_columns++;
        if (disp_sdec_load.last) begin
          bank_state[b] = BANK_DECODING;
          order_q.push_back(b);
          if (case_stop[bank_case[b]] == STOP_QUEUED) bank_stop_due[b] = int'(cycle);
        end
        bank_col[b]++;
      end

      // table bank by phase
      if (!cycle_mode && next_case % PHASE_CASES == 0 && next_case != 0 &&
          ct_phase_bank != bit'((next_case / PHASE_CASES) % 2)) begin
        ct_phase_bank = bit'((next_case / PHASE_CASES) % 2);
        ct_inval_done = 1'b0;
      end

      // start loads; now and then hold them until both banks are free, so two loads interleave
      if (gather && bank_state[0] == BANK_IDLE && bank_state[1] == BANK_IDLE && (&sdec_disp_bank_free))
        gather = 1'b0;
      start_now = chance(50);
      if (!cycle_mode && next_case % PHASE_CASES == PHASE_CASES / 2 && next_case != stale_case) begin
        stale_pending = 1'b1;
        stale_case = next_case;
      end
      stale_hold = stale_pending && next_case > 0 && next_case < case_count &&
          case_code[next_case] != case_code[next_case-1];
      for (int b = 0; b < SDEC_BANKS; b++) begin
        if (next_case < case_count && bank_state[b] == BANK_IDLE && sdec_disp_bank_free[b] &&
            !gather && !stale_hold && (cycle_mode || after_reset || start_now)) begin
          after_reset = 1'b0;
          bank_state[b] = BANK_LOADING;
          bank_case[b] = next_case;
          bank_col[b] = code_first_col(case_code[next_case]);
          bank_table[b] = ct_phase_bank;
          bank_accepted[b] = 0;
          bank_iter_seen[b] = 0;
          bank_stop_due[b] = -1;
          bank_stop_sent[b] = 1'b0;
          bank_stop_taken[b] = 1'b0;
          bank_stop_queued[b] = 1'b0;
          bank_hold_done[b] = case_stop[next_case] == STOP_OFFERED;
          bank_stop_first[b] = 1'b0;
          bank_compare[b] = 1'b0;
          ct_bank_users[ct_phase_bank]++;
          if (bank_state[1-b] == BANK_LOADING) interleaved_count++;
          next_case++;
          if (!cycle_mode && chance(5)) gather = 1'b1;
        end
      end

      if (!disp_sdec_load_valid || sdec_disp_load_ready) begin
        int pick;
        pick = -1;
        if (bank_state[0] == BANK_LOADING && bank_state[1] == BANK_LOADING)
          pick = (chance(50) || cycle_mode) ? int'(load_turn) : 1 - int'(load_turn);
        else if (bank_state[0] == BANK_LOADING) pick = 0;
        else if (bank_state[1] == BANK_LOADING) pick = 1;
        if (pick >= 0 && pace(80)) begin
          sdec_load_t  load;
          int unsigned ci;
          int unsigned code;
          ci = bank_case[pick];
          code = case_code[ci];
          load.bank = SDEC_BANK_W'(pick);
          load.tag = TAG_W'(ci);
          load.code.bank = bank_table[pick];
          load.code.code = CT_CODE_W'(slot_of(bank_table[pick], code));
          load.first = bank_col[pick] == code_first_col(code);
          load.last = bank_col[pick] == int'(code_rec[code].n_cols) - 1;
          load.col = COL_W'(bank_col[pick]);
          load.llr = llr_mem[case_llr_base[ci]+bank_col[pick]-code_first_col(code)];
          // lanes above Z carry no data and are filled with noise
          if (code_z(code) == Z_HALF)
            for (int j = Z_HALF; j < Z_MAX; j++) load.llr[j] = LLR_W'(rand32());
          disp_sdec_load <= load;
          disp_sdec_load_valid <= 1'b1;
          load_turn = 1 - pick;
        end
      end

      // stops first, then drain and release commands
      if (!cmd_pending) begin
        bit issued;
        issued = 1'b0;
        for (int b = 0; b < SDEC_BANKS && !issued; b++) begin
          bit due;
          due = !bank_stop_sent[b] && (
              (bank_state[b] == BANK_DECODING && bank_stop_due[b] >= 0 && cycle >= bank_stop_due[b]) ||
              (bank_state[b] == BANK_DECODING && case_stop[bank_case[b]] == STOP_OFFERED &&
               sdec_disp_done_valid && sdec_disp_done.bank == SDEC_BANK_W'(b)) ||
              (bank_state[b] == BANK_DONE && bank_stop_first[b]));
          if (due) begin
            disp_sdec_cmd <= '{bank: SDEC_BANK_W'(b), cmd: BANK_CMD_STOP};
            disp_sdec_cmd_valid <= 1'b1;
            bank_stop_sent[b]  = 1'b1;
            bank_stop_first[b] = 1'b0;
            stop_sent_count[case_stop[bank_case[b]]]++;
            cmd_pending = 1'b1;
            issued = 1'b1;
          end
        end
        for (int b = 0; b < SDEC_BANKS && !issued; b++) begin
          if (cmd_queue_valid[b] && !bank_stop_first[b] && pace(
                  60
              ) && !(cmd_queue[b] == BANK_CMD_DRAIN && drain_busy)) begin
            disp_sdec_cmd <= '{bank: SDEC_BANK_W'(b), cmd: cmd_queue[b]};
            disp_sdec_cmd_valid <= 1'b1;
            cmd_queue_valid[b] = 1'b0;
            if (cmd_queue[b] == BANK_CMD_DRAIN) drain_busy = 1'b1;
            cmd_pending = 1'b1;
            issued = 1'b1;
          end
        end
      end

      // a result held back until its stop has been taken; a stopped result of the other bank
      // may be offered first and is let through
      begin
        bit hold;
        hold = 1'b0;
        for (int b = 0; b < SDEC_BANKS; b++)
        if (bank_hold_done[b] && order_q.size() > 0 && order_q[0] == b &&
              (!bank_stop_taken[b] || cycle < bank_hold_until[b]) &&
              !(sdec_disp_done_valid && sdec_disp_done.bank != SDEC_BANK_W'(b) && !disp_sdec_done_ready))
          hold = 1'b1;
        disp_sdec_done_ready <= !hold && pace(60);
      end
      disp_sdec_drain_ready <= pace(70);

      // code table loads
      ct_sdec_beat_valid <= 1'b0;
      ct_sdec_inval_valid <= 1'b0;
      if (ct_sdec_load_ready && sdec_ct_load_valid) begin
        if (sdec_ct_load_req.list != LIST_LAYER)
          fail(0, "code load list", int'(LIST_LAYER), int'(sdec_ct_load_req.list));
        ct_busy = 1'b1;
        ct_client = CLIENT;
        ct_code = (int'(sdec_ct_load_req.code.code) + ct_rotation[sdec_ct_load_req.code.bank]) % CODES;
        ct_index = 0;
        ct_wait = cycle_mode ? 0 : rand32() % 4;
        reload_count++;
      end else if (!ct_busy && !cycle_mode && chance(1)) begin
        // a load for another client, which the core must ignore
        ct_busy   = 1'b1;
        ct_client = rand32() % CT_CLIENTS;
        if (ct_client == CLIENT) ct_client = CT_CLIENT_SDEC + 1 - CORE;
        ct_code  = rand32() % CODES;
        ct_index = 0;
        ct_wait  = rand32() % 3;
      end
      if (ct_busy && ct_wait > 0) begin
        ct_wait--;
      end else if (ct_busy) begin
        ct_load_beat_t beat;
        logic [CT_WORD_W-1:0] word;
        word = code_list[ct_code][ct_index];
        beat.client = CT_CLIENT_W'(ct_client);
        beat.first = ct_index == 0;
        beat.last = ct_index == code_edges[ct_code] - 1;
        beat.index = EDGE_IDX_W'(ct_index);
        beat.edge_entry = '{
            last: word[19],
            row: word[18:16],
            col: word[15:9],
            shift: SHIFT_W'(word[8:0])
        };
        ct_sdec_beat <= beat;
        ct_sdec_beat_valid <= 1'b1;
        ct_sdec_rec <= code_rec[ct_code];
        ct_index++;
        if (beat.last) ct_busy = 1'b0;
      end else begin
        logic [63:0] noise;
        noise = {rand32(), rand32()};
        ct_sdec_rec  <= code_rec[rand32()%CODES];
        ct_sdec_beat <= noise[$bits(ct_load_beat_t)-1:0];
      end
      ct_sdec_load_ready <= !ct_busy && pace(50);

      // invalidate and remap the table bank out of use
      if (!cycle_mode && !ct_inval_done && !ct_busy && next_case >= PHASE_CASES &&
          ct_bank_users[!ct_phase_bank] == 0 && chance(
              10
          )) begin
        ct_sdec_inval_valid <= 1'b1;
        ct_sdec_inval_bank  <= !ct_phase_bank;
        ct_rotation[!ct_phase_bank] = (ct_rotation[!ct_phase_bank] + 1) % CODES;
        ct_inval_done = 1'b1;
        inval_count++;
      end else if (stale_hold && !ct_busy && bank_state[0] == BANK_IDLE &&
                   bank_state[1] == BANK_IDLE && ct_bank_users[ct_phase_bank] == 0) begin
        // the next code is remapped to the slot of the previous one, which the core still holds
        // in a local copy, so only the invalidation makes it load the new content
        int unsigned slot;
        slot = slot_of(ct_phase_bank, case_code[next_case-1]);
        ct_sdec_inval_valid <= 1'b1;
        ct_sdec_inval_bank  <= ct_phase_bank;
        ct_rotation[ct_phase_bank] = (case_code[next_case] + CODES - slot) % CODES;
        stale_pending = 1'b0;
        stale_count++;
        inval_count++;
      end

      // one reset in mid-decode, then a load in the first cycle after it
      if (!cycle_mode && !reset_done && next_case >= case_count / 2) begin
        for (int b = 0; b < SDEC_BANKS; b++)
        if (bank_state[b] == BANK_DECODING && bank_iter_seen[b] > 0 && !reset_done) begin
          reset_done = 1'b1;
          reset_pending = 1'b1;
        end
      end

      if (cycle - last_progress > STALL_LIMIT) begin
        $display("ERROR no progress for %0d cycles: next case %0d, finished %0d", STALL_LIMIT,
                 next_case, cases_finished);
        for (int b = 0; b < SDEC_BANKS; b++)
        $display(
            "  bank %0d: state %0d, case %0d, %0d summaries, stop phase %0d sent %0b taken %0b due %0d, last summary at %0d",
            b,
            bank_state[b],
            bank_case[b],
            bank_iter_seen[b],
            case_stop[bank_case[b]],
            bank_stop_sent[b],
            bank_stop_taken[b],
            bank_stop_due[b],
            bank_last_iter[b]
        );
        $display(
            "  done valid %0b, command valid %0b ready %0b, code load valid %0b, code table busy %0b",
            sdec_disp_done_valid, disp_sdec_cmd_valid, sdec_disp_cmd_ready, sdec_ct_load_valid,
            ct_busy);
        failures++;
        // the watchdog fails the test; a reset then clears the core so the remaining cases still run
        stall_count++;
        if (stall_count >= STALLS_MAX) report();
        reset_pending = 1'b1;
        last_progress = cycle;
      end
      if (cases_finished == case_count) report();
    end
  end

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
