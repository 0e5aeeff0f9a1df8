// the stimulus is one clocked process with blocking assignments, and its bookkeeping
// integers are wider than the fields they index
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module grl_hdec_tb;
  import grl_pkg::*;

  localparam int unsigned CODES = 4;
  localparam int unsigned PHASE_CASES = 150;
  localparam int unsigned STALL_LIMIT = 40000;
  localparam int unsigned FAILURES_SHOWN = 20;
  localparam int unsigned SLOW_FIRST_CASE = 40;
  localparam int unsigned SLOW_CASES = 24;
  localparam int unsigned SLOW_TAKE_GAP = 3000;

  typedef enum logic [2:0] {
    BANK_IDLE,
    BANK_LOADING,
    BANK_DECODING,
    BANK_DONE,
    BANK_DRAINING,
    BANK_RELEASED
  } bank_state_e;

  logic clk;
  logic rst_n;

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
  logic hdec_iter_valid;
  hdec_iter_t hdec_iter;
  logic hdec_ct_load_valid;
  ct_load_req_t hdec_ct_load_req;
  logic ct_hdec_load_ready;
  logic ct_hdec_beat_valid;
  ct_load_beat_t ct_hdec_beat;
  code_rec_t ct_hdec_rec;
  logic ct_hdec_inval_valid;
  logic ct_hdec_inval_bank;

  grl_hdec u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .disp_hdec_load_valid (disp_hdec_load_valid),
      .disp_hdec_load       (disp_hdec_load),
      .hdec_disp_load_ready (hdec_disp_load_ready),
      .hdec_disp_bank_free  (hdec_disp_bank_free),
      .hdec_disp_done_valid (hdec_disp_done_valid),
      .hdec_disp_done       (hdec_disp_done),
      .disp_hdec_done_ready (disp_hdec_done_ready),
      .disp_hdec_cmd_valid  (disp_hdec_cmd_valid),
      .disp_hdec_cmd        (disp_hdec_cmd),
      .hdec_disp_cmd_ready  (hdec_disp_cmd_ready),
      .hdec_disp_drain_valid(hdec_disp_drain_valid),
      .hdec_disp_drain      (hdec_disp_drain),
      .disp_hdec_drain_ready(disp_hdec_drain_ready),
      .hdec_iter_valid      (hdec_iter_valid),
      .hdec_iter            (hdec_iter),
      .hdec_ct_load_valid   (hdec_ct_load_valid),
      .hdec_ct_load_req     (hdec_ct_load_req),
      .ct_hdec_load_ready   (ct_hdec_load_ready),
      .ct_hdec_beat_valid   (ct_hdec_beat_valid),
      .ct_hdec_beat         (ct_hdec_beat),
      .ct_hdec_rec          (ct_hdec_rec),
      .ct_hdec_inval_valid  (ct_hdec_inval_valid),
      .ct_hdec_inval_bank   (ct_hdec_inval_bank)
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
  string code_name[CODES] = '{"default", "z256", "shortened", "limits"};

  function automatic int unsigned code_z(int unsigned code);
    return code_rec[code].z512 ? Z_MAX : Z_HALF;
  endfunction

  function automatic int unsigned code_first_col(int unsigned code);
    return (int'(code_rec[code].shorten) * Z_HALF) / code_z(code);
  endfunction

  // cases
  int unsigned case_count;
  int unsigned case_code[$];
  int case_stop[$];
  bit case_converged[$];
  int unsigned case_iterations[$];
  int unsigned case_initial_weight[$];
  int unsigned case_final_weight[$];
  int unsigned case_corrected[$];
  int unsigned case_passes[$];
  int unsigned case_weight_base[$];
  int unsigned weight_mem[$];
  int unsigned case_y_base[$];
  logic [Z_MAX-1:0] y_mem[$];
  int unsigned case_x_base[$];
  logic [Z_MAX-1:0] x_mem[$];

  task automatic read_vectors();
    int fd;
    int count;
    int value;
    string token;
    logic [Z_MAX-1:0] column;
    logic [CT_WORD_W-1:0] word;

    fd = $fopen({vector_dir, "/codes.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/codes.txt", vector_dir);
    void'($fscanf(fd, "%d", count));
    if (count != CODES) $fatal(1, "codes.txt holds %0d codes", count);
    for (int c = 0; c < CODES; c++) begin
      for (int w = 0; w < CT_REC_WORDS; w++) begin
        void'($fscanf(fd, "%h", word));
        code_words[c][w] = word;
      end
      void'($fscanf(fd, "%d", value));
      code_edges[c] = value;
      for (int e = 0; e < value; e++) begin
        void'($fscanf(fd, "%h", word));
        code_list[c][e] = word;
      end
      code_rec[c] = rec_decode(code_words[c]);
    end
    $fclose(fd);

    fd = $fopen({vector_dir, "/", vector_name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", vector_dir, vector_name);
    void'($fscanf(fd, "%d", count));
    case_count = count;
    for (int i = 0; i < count; i++) begin
      int code, stop, converged, iterations, initial_weight, final_weight, corrected, passes;
      if ($fscanf(
              fd,
              "%s %d %d %d %d %d %d %d %d",
              token,
              code,
              stop,
              converged,
              iterations,
              initial_weight,
              final_weight,
              corrected,
              passes
          ) != 9 || token != "C")
        $fatal(1, "case %0d header", i);
      case_code.push_back(code);
      case_stop.push_back(stop);
      case_converged.push_back(converged != 0);
      case_iterations.push_back(iterations);
      case_initial_weight.push_back(initial_weight);
      case_final_weight.push_back(final_weight);
      case_corrected.push_back(corrected);
      case_passes.push_back(passes);
      void'($fscanf(fd, "%s", token));
      if (token != "W") $fatal(1, "case %0d weights", i);
      case_weight_base.push_back(weight_mem.size());
      for (int p = 0; p < passes; p++) begin
        void'($fscanf(fd, "%d", value));
        weight_mem.push_back(value);
      end
      case_y_base.push_back(y_mem.size());
      for (int c = code_first_col(code); c < int'(code_rec[code].n_cols); c++) begin
        if ($fscanf(fd, "%s %h", token, column) != 2 || token != "Y")
          $fatal(1, "case %0d column %0d", i, c);
        y_mem.push_back(column);
      end
      case_x_base.push_back(x_mem.size());
      if (converged != 0) begin
        for (int c = 0; c < int'(code_rec[code].n_cols); c++) begin
          if ($fscanf(fd, "%s %h", token, column) != 2 || token != "X")
            $fatal(1, "case %0d decision %0d", i, c);
          x_mem.push_back(column);
        end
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
        code_name[case_code[case_index]],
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
  bank_state_e bank_state[HDEC_BANKS];
  int unsigned bank_case[HDEC_BANKS];
  int unsigned bank_col[HDEC_BANKS];
  bit bank_table[HDEC_BANKS];
  int unsigned bank_iter_seen[HDEC_BANKS];
  int bank_stop_at[HDEC_BANKS];
  bit bank_stop_sent[HDEC_BANKS];
  int unsigned bank_load_end[HDEC_BANKS];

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
  bit cmd_busy;
  int unsigned drain_bank;
  bit drain_active;
  int unsigned drain_col;
  bit cmd_queue_valid[HDEC_BANKS];
  bank_cmd_e cmd_queue[HDEC_BANKS];
  int unsigned stopped_count;
  int unsigned drained_count;
  int unsigned interleaved_count;
  int unsigned reload_count;
  int unsigned done_cycles[$];
  int unsigned slow_wait;
  int unsigned slow_taken_count;
  bit done_held;
  hdec_done_t done_held_report;

  // code table server
  bit ct_busy;
  int unsigned ct_wait;
  int unsigned ct_code;
  int unsigned ct_index;
  int unsigned ct_client;
  bit ct_table_bank;

  task automatic check_done(int unsigned bank, hdec_done_t done);
    int unsigned case_number;
    case_number = bank_case[bank];
    if (done.tag != TAG_W'(case_number))
      fail(case_number, "done tag", int'(case_number % TAGS), int'(done.tag));
    if (done.stopped) begin
      if (bank_stop_at[bank] < 0 || !bank_stop_sent[bank])
        fail(case_number, "stopped without a stop", 0, 1);
      stopped_count++;
      return;
    end
    if (done.converged != case_converged[case_number])
      fail(case_number, "converged", int'(case_converged[case_number]), int'(done.converged));
    if (int'(done.iterations) != int'(case_iterations[case_number]))
      fail(case_number, "iterations", int'(case_iterations[case_number]), int'(done.iterations));
    if (int'(done.initial_weight) != int'(case_initial_weight[case_number]))
      fail(case_number, "initial weight", int'(case_initial_weight[case_number]),
           int'(done.initial_weight));
    if (int'(done.final_weight) != int'(case_final_weight[case_number]))
      fail(case_number, "final weight", int'(case_final_weight[case_number]),
           int'(done.final_weight));
    if (bank_iter_seen[bank] != case_passes[case_number])
      fail(case_number, "weight reports before done", int'(case_passes[case_number]),
           int'(bank_iter_seen[bank]));
  endtask

  task automatic check_iter(hdec_iter_t report);
    int unsigned bank;
    int unsigned case_number;
    bank = int'(report.bank);
    case_number = bank_case[bank];
    if (bank_state[bank] != BANK_DECODING) begin
      fail(case_number, $sformatf("weight report on bank %0d in state %0d", bank, bank_state[bank]),
           0, 1);
      return;
    end
    if (report.iteration != ITER_W'(bank_iter_seen[bank]))
      fail(case_number, "pass number of weight report", int'(bank_iter_seen[bank]),
           int'(report.iteration));
    else if (bank_iter_seen[bank] >= case_passes[case_number])
      fail(case_number, "extra weight report", int'(case_passes[case_number]),
           int'(bank_iter_seen[bank] + 1));
    else if (int'(report.weight) != int'(weight_mem[case_weight_base[case_number]+bank_iter_seen[bank]]))
      fail(case_number, $sformatf("weight after pass %0d", bank_iter_seen[bank]),
           int'(weight_mem[case_weight_base[case_number]+bank_iter_seen[bank]]),
           int'(report.weight));
    bank_iter_seen[bank]++;
  endtask

  task automatic check_drain(drain_col_t beat);
    int unsigned case_number;
    int unsigned code;
    int unsigned z;
    logic [Z_MAX-1:0] mask;
    logic [Z_MAX-1:0] expected;
    case_number = bank_case[drain_bank];
    code = case_code[case_number];
    z = code_z(code);
    mask = (z == Z_MAX) ? '1 : {{(Z_MAX - Z_HALF) {1'b0}}, {Z_HALF{1'b1}}};
    if (!drain_active) begin
      // the drain may start at column 0 or at the first stored column
      if (!beat.first || (beat.col != 0 && beat.col != COL_W'(code_first_col(code))))
        fail(case_number, "first drained column", int'(code_first_col(code)), int'(beat.col));
      drain_col = int'(beat.col);
      drain_active = 1'b1;
    end else if (beat.first) begin
      fail(case_number, "first flag inside a drain", 0, 1);
    end
    if (beat.col != COL_W'(drain_col))
      fail(case_number, "drained column order", int'(drain_col), int'(beat.col));
    if (beat.tag != TAG_W'(case_number))
      fail(case_number, "drain tag", int'(case_number % TAGS), int'(beat.tag));
    if (beat.code.bank != bank_table[drain_bank] || beat.code.code != CT_CODE_W'(slot_of(
            bank_table[drain_bank], code
        )))
      fail(case_number, "drain code reference", int'(slot_of(bank_table[drain_bank], code)),
           int'(beat.code.code));
    if (beat.geom.z512 != code_rec[code].z512 || beat.geom.n_cols != code_rec[code].n_cols ||
        beat.geom.m_rows != code_rec[code].m_rows || beat.geom.shorten != code_rec[code].shorten)
      fail(case_number, "drain geometry", 0, 1);
    expected = x_mem[case_x_base[case_number]+drain_col];
    if (((beat.bits ^ expected) & mask) != '0) begin
      int unsigned wrong;
      wrong = $countones((beat.bits ^ expected) & mask);
      fail(case_number, $sformatf("decision bits wrong in column %0d", drain_col), int'(0),
           int'(wrong));
    end
    if (beat.last != (drain_col == int'(code_rec[code].n_cols) - 1))
      fail(case_number, $sformatf("last flag at column %0d", drain_col),
           int'(drain_col == int'(code_rec[code].n_cols) - 1), int'(beat.last));
    if (beat.last) begin
      if (beat.corrected != CORRECTED_W'(case_corrected[case_number]))
        fail(case_number, "corrected count", int'(case_corrected[case_number]),
             int'(beat.corrected));
      drain_active = 1'b0;
      cmd_busy = 1'b0;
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

  // ready and valid pacing
  function automatic bit pace(int unsigned percent);
    return cycle_mode ? 1'b1 : chance(percent);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      disp_hdec_load <= '0;
      disp_hdec_cmd <= '0;
      ct_hdec_beat <= '0;
      ct_hdec_rec <= '0;
      ct_hdec_inval_bank <= 1'b0;
      disp_hdec_load_valid <= 1'b0;
      disp_hdec_done_ready <= 1'b0;
      disp_hdec_cmd_valid <= 1'b0;
      disp_hdec_drain_ready <= 1'b0;
      ct_hdec_load_ready <= 1'b0;
      ct_hdec_beat_valid <= 1'b0;
      ct_hdec_inval_valid <= 1'b0;
      if (hdec_disp_load_ready || hdec_disp_cmd_ready || hdec_disp_done_valid || hdec_disp_drain_valid ||
          hdec_iter_valid || hdec_ct_load_valid) begin
        $display("%t ERROR handshake active in reset", $time);
        failures++;
      end
      done_held = 1'b0;
      if (reset_pending) abandon_in_flight();
    end else begin
      cycle++;

      // weight reports
      if (hdec_iter_valid) check_iter(hdec_iter);

      // an offered result stays on show until it is taken
      if (done_held && !hdec_disp_done_valid)
        fail(0, "done valid dropped before the transfer", 1, 0);
      else if (done_held && hdec_disp_done != done_held_report)
        fail(bank_case[done_held_report.bank], "done payload changed before the transfer",
             int'(done_held_report.bank), int'(hdec_disp_done.bank));
      done_held = hdec_disp_done_valid && !disp_hdec_done_ready;
      done_held_report = hdec_disp_done;

      // done results
      if (hdec_disp_done_valid && disp_hdec_done_ready) begin
        int unsigned b;
        b = int'(hdec_disp_done.bank);
        if (bank_state[b] != BANK_DECODING) begin
          fail(bank_case[b], $sformatf("done on bank %0d in state %0d", b, bank_state[b]), 0, 1);
        end else begin
          check_done(b, hdec_disp_done);
          done_cycles.push_back(cycle);
          bank_state[b] = BANK_DONE;
          cmd_queue_valid[b] = 1'b1;
          cmd_queue[b] = (hdec_disp_done.converged && !hdec_disp_done.stopped) ?
              BANK_CMD_DRAIN : BANK_CMD_RELEASE;
          last_progress = cycle;
        end
      end

      // drained columns
      if (hdec_disp_drain_valid && disp_hdec_drain_ready) begin
        if (!cmd_busy || bank_state[drain_bank] != BANK_DRAINING)
          fail(0, "drain column without a drain command", 0, 1);
        else check_drain(hdec_disp_drain);
      end

      // commands
      if (disp_hdec_cmd_valid && hdec_disp_cmd_ready) begin
        int unsigned b;
        b = int'(disp_hdec_cmd.bank);
        disp_hdec_cmd_valid <= 1'b0;
        unique case (disp_hdec_cmd.cmd)
          BANK_CMD_DRAIN: begin
            bank_state[b] = BANK_DRAINING;
            drain_bank = b;
            drain_active = 1'b0;
          end
          BANK_CMD_RELEASE: begin
            cmd_busy = 1'b0;
            bank_state[b] = BANK_RELEASED;
            finish_case(b);
          end
          default: begin
            cmd_busy = 1'b0;
          end
        endcase
      end

      // released banks come back once the decoder shows them free
      for (int b = 0; b < HDEC_BANKS; b++) begin
        if (bank_state[b] == BANK_RELEASED && hdec_disp_bank_free[b]) bank_state[b] = BANK_IDLE;
      end

      // load columns
      if (disp_hdec_load_valid && hdec_disp_load_ready) begin
        int unsigned b;
        b = int'(disp_hdec_load.bank);
        disp_hdec_load_valid <= 1'b0;
        if (disp_hdec_load.last) begin
          bank_state[b] = BANK_DECODING;
          bank_load_end[b] = cycle;
        end
        bank_col[b]++;
      end

      // start loads, table bank by phase
      if (!cycle_mode && next_case % PHASE_CASES == 0 && next_case != 0 &&
          ct_phase_bank != bit'((next_case / PHASE_CASES) % 2)) begin
        ct_phase_bank = bit'((next_case / PHASE_CASES) % 2);
        ct_inval_done = 1'b0;
      end
      // now and then hold new loads until both banks are free, so two loads interleave
      if (gather && bank_state[0] == BANK_IDLE && bank_state[1] == BANK_IDLE && (&hdec_disp_bank_free))
        gather = 1'b0;
      start_now = chance(50);
      for (int b = 0; b < HDEC_BANKS; b++) begin
        if (next_case < case_count && bank_state[b] == BANK_IDLE && hdec_disp_bank_free[b] &&
            !gather && (cycle_mode || after_reset || start_now)) begin
          if (after_reset && !(&hdec_disp_bank_free))
            fail(next_case, "banks free after reset", 3, int'(hdec_disp_bank_free));
          after_reset = 1'b0;
          bank_state[b] = BANK_LOADING;
          bank_case[b] = next_case;
          bank_col[b] = code_first_col(case_code[next_case]);
          bank_table[b] = ct_phase_bank;
          bank_iter_seen[b] = 0;
          bank_stop_at[b] = case_stop[next_case];
          bank_stop_sent[b] = 1'b0;
          ct_bank_users[ct_phase_bank]++;
          if (bank_state[1-b] == BANK_LOADING) interleaved_count++;
          next_case++;
          if (!cycle_mode && chance(5)) gather = 1'b1;
        end
      end

      if (!disp_hdec_load_valid || hdec_disp_load_ready) begin
        int pick;
        pick = -1;
        if (bank_state[0] == BANK_LOADING && bank_state[1] == BANK_LOADING)
          pick = (chance(50) || cycle_mode) ? int'(load_turn) : 1 - int'(load_turn);
        else if (bank_state[0] == BANK_LOADING) pick = 0;
        else if (bank_state[1] == BANK_LOADING) pick = 1;
        if (pick >= 0 && (cycle_mode ? (cycle % 2 == 0) : chance(80))) begin
          hdec_load_t  load;
          int unsigned case_number;
          int unsigned code;
          case_number = bank_case[pick];
          code = case_code[case_number];
          load.bank = HDEC_BANK_W'(pick);
          load.tag = TAG_W'(case_number);
          load.code.bank = bank_table[pick];
          load.code.code = CT_CODE_W'(slot_of(bank_table[pick], code));
          load.first = bank_col[pick] == code_first_col(code);
          load.last = bank_col[pick] == int'(code_rec[code].n_cols) - 1;
          load.col = COL_W'(bank_col[pick]);
          load.hard = y_mem[case_y_base[case_number]+bank_col[pick]-code_first_col(code)];
          disp_hdec_load <= load;
          disp_hdec_load_valid <= 1'b1;
          load_turn = 1 - pick;
        end
      end

      // stop requests and bank commands
      if (!disp_hdec_cmd_valid || hdec_disp_cmd_ready) begin
        bit issued;
        issued = 1'b0;
        for (int b = 0; b < HDEC_BANKS && !issued; b++) begin
          if (bank_state[b] == BANK_DECODING && bank_stop_at[b] >= 0 && !bank_stop_sent[b] &&
              cycle >= bank_load_end[b] + bank_stop_at[b] && !cmd_busy &&
              !(hdec_disp_done_valid && hdec_disp_done.bank == HDEC_BANK_W'(b))) begin
            disp_hdec_cmd <= '{bank: HDEC_BANK_W'(b), cmd: BANK_CMD_STOP};
            disp_hdec_cmd_valid <= 1'b1;
            bank_stop_sent[b] = 1'b1;
            cmd_busy = 1'b1;
            issued = 1'b1;
          end
        end
        for (int b = 0; b < HDEC_BANKS && !issued; b++) begin
          if (cmd_queue_valid[b] && !cmd_busy && pace(60)) begin
            disp_hdec_cmd <= '{bank: HDEC_BANK_W'(b), cmd: cmd_queue[b]};
            disp_hdec_cmd_valid <= 1'b1;
            cmd_queue_valid[b] = 1'b0;
            cmd_busy = 1'b1;
            issued = 1'b1;
          end
        end
      end

      // a stretch of cases where one result is taken every SLOW_TAKE_GAP cycles, as when the
      // dispatcher waits for output buffers, so results of both banks wait behind each other
      if (!cycle_mode && next_case >= SLOW_FIRST_CASE && next_case < SLOW_FIRST_CASE + SLOW_CASES)
      begin
        if (hdec_disp_done_valid && disp_hdec_done_ready) slow_taken_count++;
        if (slow_wait > 0) slow_wait--;
        disp_hdec_done_ready <= hdec_disp_done_valid && !disp_hdec_done_ready && slow_wait == 0;
        if (hdec_disp_done_valid && !disp_hdec_done_ready && slow_wait == 0)
          slow_wait = SLOW_TAKE_GAP;
      end else begin
        disp_hdec_done_ready <= pace(60);
      end
      disp_hdec_drain_ready <= pace(70);

      // code table loads
      ct_hdec_beat_valid <= 1'b0;
      ct_hdec_inval_valid <= 1'b0;
      if (ct_hdec_load_ready && hdec_ct_load_valid) begin
        if (hdec_ct_load_req.list != LIST_COLUMN)
          fail(0, "code load list", int'(LIST_COLUMN), int'(hdec_ct_load_req.list));
        if (int'(hdec_ct_load_req.code.code) >= CODES)
          fail(0, "code load index", int'(0), int'(hdec_ct_load_req.code.code));
        ct_busy = 1'b1;
        ct_client = CT_CLIENT_HDEC;
        ct_table_bank = hdec_ct_load_req.code.bank;
        ct_code = (int'(hdec_ct_load_req.code.code) + ct_rotation[ct_table_bank]) % CODES;
        ct_index = 0;
        ct_wait = cycle_mode ? 0 : rand32() % 4;
        reload_count++;
      end else if (!ct_busy && !cycle_mode && chance(1)) begin
        // a load for the checker, which the decoder must ignore
        ct_busy   = 1'b1;
        ct_client = CT_CLIENT_CHK;
        ct_code   = rand32() % CODES;
        ct_index  = 0;
        ct_wait   = rand32() % 3;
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
        ct_hdec_beat <= beat;
        ct_hdec_beat_valid <= 1'b1;
        ct_hdec_rec <= code_rec[ct_code];
        ct_index++;
        if (beat.last) ct_busy = 1'b0;
      end else begin
        logic [63:0] noise;
        noise = {rand32(), rand32()};
        ct_hdec_rec  <= code_rec[rand32()%CODES];
        ct_hdec_beat <= noise[$bits(ct_load_beat_t)-1:0];
      end
      ct_hdec_load_ready <= !ct_busy && pace(50);

      // invalidate and rewrite the table bank out of use
      if (!cycle_mode && !ct_inval_done && !ct_busy && next_case >= PHASE_CASES &&
          ct_bank_users[!ct_phase_bank] == 0 && chance(
              10
          )) begin
        ct_hdec_inval_valid <= 1'b1;
        ct_hdec_inval_bank  <= !ct_phase_bank;
        ct_rotation[!ct_phase_bank] = (ct_rotation[!ct_phase_bank] + 1) % CODES;
        ct_inval_done = 1'b1;
      end

      // one reset in mid-traffic, then loads resume in the first cycle after it
      if (!cycle_mode && !reset_done && next_case >= case_count / 2 &&
          bank_state[0] != BANK_IDLE && bank_state[1] != BANK_IDLE) begin
        reset_done = 1'b1;
        reset_pending = 1'b1;
      end

      if (cycle - last_progress > STALL_LIMIT) begin
        $display("ERROR no progress for %0d cycles: next case %0d, finished %0d, banks %0d %0d",
                 STALL_LIMIT, next_case, cases_finished, bank_state[0], bank_state[1]);
        failures++;
        report();
      end
      if (cases_finished == case_count) report();
    end
  end

  task automatic abandon_in_flight();
    for (int b = 0; b < HDEC_BANKS; b++) begin
      if (bank_state[b] != BANK_IDLE && bank_state[b] != BANK_RELEASED) begin
        finish_case(b);
        abandoned_count++;
      end
      bank_state[b] = BANK_IDLE;
      cmd_queue_valid[b] = 1'b0;
    end
    cmd_busy = 1'b0;
    drain_active = 1'b0;
    ct_busy = 1'b0;
    gather = 1'b0;
    after_reset = 1'b1;
    reset_pending = 1'b0;
  endtask

  task automatic report();
    if (cycle_mode) begin
      int unsigned total;
      int unsigned worst;
      total = 0;
      worst = 0;
      for (int i = 2; i < done_cycles.size(); i++) begin
        total += done_cycles[i] - done_cycles[i-1];
        if (done_cycles[i] - done_cycles[i-1] > worst) worst = done_cycles[i] - done_cycles[i-1];
      end
      if (done_cycles.size() > 3) begin
        $display(
            "hdec-cycles: %0d default codewords at 3 iterations, %0d cycles per codeword (worst %0d), requirement 600",
            done_cycles.size() - 2, total / (done_cycles.size() - 2), worst);
        if (total / (done_cycles.size() - 2) > 600) begin
          $display("ERROR cycles per codeword above 600");
          failures++;
        end
      end else begin
        $display("ERROR too few codewords measured");
        failures++;
      end
    end
    $display(
        "%0d codewords in %0d cycles: %0d drained, %0d stopped, %0d cut by reset, %0d interleaved loads, %0d code loads, %0d results taken slowly",
        cases_finished, cycle, drained_count, stopped_count, abandoned_count, interleaved_count,
        reload_count, slow_taken_count);
    if (!cycle_mode && slow_taken_count == 0) begin
      $display("ERROR no result taken in the slow stretch");
      failures++;
    end
    if (failure_fd != 0) $fclose(failure_fd);
    if (failures != 0) begin
      $display("FAIL %0d mismatches", failures);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/model/hdec";
    if (!$value$plusargs("cases=%s", vector_name)) vector_name = "cases.txt";
    if (!$value$plusargs("failures=%s", failure_path)) failure_path = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    cycle_mode = $test$plusargs("cycles");
    rng_state  = seed * 32'h9E3779B9 + 1;
    failure_fd = failure_path != "" ? $fopen(failure_path, "w") : 0;
    read_vectors();
    $display("%0d codewords loaded from %s/%s", case_count, vector_dir, vector_name);
    for (int b = 0; b < HDEC_BANKS; b++) bank_state[b] = BANK_IDLE;
    ct_rotation[0] = 0;
    ct_rotation[1] = 1;
    // a falling edge before the first clock, because a reset that starts low resets no flop until then
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (reset_pending);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

endmodule
