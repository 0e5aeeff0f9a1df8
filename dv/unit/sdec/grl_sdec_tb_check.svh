function automatic int unsigned summary_check(int unsigned case_number, int unsigned i);
  return sum_check[case_sum_base[case_number]+i];
endfunction

task automatic check_done(int unsigned bank, sdec_done_t done);
  int unsigned case_number;
  int phase;
  case_number = bank_case[bank];
  phase = case_stop[case_number];
  bank_compare[bank] = 1'b0;
  if (done.tag != TAG_W'(case_number))
    fail(case_number, "done tag", int'(case_number % TAGS), int'(done.tag));
  if (done.stopped) begin
    stop_hit_count[phase]++;
    stop_latency_sum += cycle - bank_stop_cycle[bank];
    if (cycle - bank_stop_cycle[bank] > stop_latency_max)
      stop_latency_max = cycle - bank_stop_cycle[bank];
    if (!bank_stop_taken[bank] || phase == STOP_OFFERED || phase == STOP_REPORTED)
      fail(case_number, "stopped without a stop that can take effect", 0, 1);
    if (done.converged) fail(case_number, "converged with stopped", 0, 1);
    if (int'(done.iterations) >= int'(case_iterations[case_number]))
      fail(case_number, "stopped at or after the natural end, iterations",
           int'(case_iterations[case_number]) - 1, int'(done.iterations));
    else if (int'(done.final_weight) != (done.iterations == 0 ? 0 : int'(summary_check(
            case_number, int'(done.iterations) - 1
        ))))
      fail(case_number, $sformatf("stopped final weight after %0d iterations", done.iterations),
           done.iterations == 0 ? 0 : int'(summary_check(case_number, int'(done.iterations) - 1)),
           int'(done.final_weight));
    if (bank_iter_seen[bank] != int'(done.iterations))
      fail(case_number, "summaries before a stopped done", int'(done.iterations),
           int'(bank_iter_seen[bank]));
    if (bank_stop_queued[bank] && done.iterations != 0)
      fail(case_number, "iterations after a stop while queued", 0, int'(done.iterations));
    // with k summaries out when the stop is taken, at most iteration k + 2 can be under way
    if (int'(done.iterations) > int'(bank_stop_seen[bank]) + 2)
      fail(case_number, "iterations after a stop", int'(bank_stop_seen[bank]) + 2,
           int'(done.iterations));
    return;
  end
  if (bank_stop_queued[bank]) fail(case_number, "stop while queued ignored", 1, 0);
  if (bank_stop_taken[bank] && phase != STOP_OFFERED &&
      int'(bank_stop_seen[bank]) + 2 < int'(case_iterations[case_number]))
    fail(case_number, $sformatf("stop taken after %0d summaries ignored", bank_stop_seen[bank]), 1,
         0);
  bank_compare[bank] = 1'b1;
  compared_count++;
  if (done.converged != case_converged[case_number])
    fail(case_number, "converged", int'(case_converged[case_number]), int'(done.converged));
  if (int'(done.iterations) != int'(case_iterations[case_number]))
    fail(case_number, "iterations", int'(case_iterations[case_number]), int'(done.iterations));
  if (int'(done.final_weight) != int'(case_final_weight[case_number]))
    fail(case_number, "final weight", int'(case_final_weight[case_number]),
         int'(done.final_weight));
  if (bank_iter_seen[bank] != case_summaries[case_number])
    fail(case_number, "summaries before done", int'(case_summaries[case_number]),
         int'(bank_iter_seen[bank]));
endtask

task automatic check_iter(sdec_iter_t report);
  int unsigned bank;
  int unsigned case_number;
  int unsigned i;
  int unsigned code;
  bank = int'(report.bank);
  case_number = bank_case[bank];
  if (bank_state[bank] != BANK_DECODING) begin
    fail(case_number, $sformatf("summary on bank %0d in state %0d", bank, bank_state[bank]), 0, 1);
    return;
  end
  if (order_q.size() == 0 || order_q[0] != bank)
    fail(case_number, "summary of a bank that is not first in load order", 0, 1);
  i = bank_iter_seen[bank];
  if (report.tag != TAG_W'(case_number))
    fail(case_number, "summary tag", int'(case_number % TAGS), int'(report.tag));
  if (int'(report.iteration) != int'(i + 1))
    fail(case_number, "iteration number of summary", int'(i + 1), int'(report.iteration));
  else if (i >= case_summaries[case_number])
    fail(case_number, "extra summary", int'(case_summaries[case_number]), int'(i + 1));
  else begin
    iterations_compared++;
    if (int'(report.check_weight) != int'(sum_check[case_sum_base[case_number]+i]))
      fail(case_number, $sformatf("C of iteration %0d", i + 1),
           int'(sum_check[case_sum_base[case_number]+i]), int'(report.check_weight));
    if (int'(report.sign_changes) != int'(sum_change[case_sum_base[case_number]+i]))
      fail(case_number, $sformatf("D of iteration %0d", i + 1),
           int'(sum_change[case_sum_base[case_number]+i]), int'(report.sign_changes));
  end

  // iteration length per code, and stops timed from this summary
  code = case_code[case_number];
  if (i > 0) begin
    int unsigned period;
    period = cycle - bank_last_iter[bank];
    period_sum[code] += period;
    period_count[code]++;
    period_last[code] = period;
    if (period_min[code] == 0 || period < period_min[code]) period_min[code] = period;
  end
  if (!bank_stop_sent[bank] && bank_stop_due[bank] < 0 && i + 1 == case_stop_after[case_number]) begin
    int unsigned period;
    int unsigned delay;
    period = (i > 0) ? cycle - bank_last_iter[bank] : period_last[code];
    unique case (case_stop[case_number])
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
    if (case_stop[case_number] >= STOP_EARLY && case_stop[case_number] <= STOP_BOUNDARY)
      bank_stop_due[bank] = int'(cycle + delay);
  end
  bank_last_iter[bank] = cycle;
  bank_iter_seen[bank]++;
  last_progress = cycle;
endtask

task automatic check_drain(drain_col_t beat);
  int unsigned case_number;
  int unsigned code;
  int unsigned first;
  logic [Z_MAX-1:0] mask;
  logic [Z_MAX-1:0] expected;
  logic [Z_MAX-1:0] hard;
  case_number = bank_case[drain_bank];
  code = case_code[case_number];
  first = code_first_col(code);
  mask = lane_mask(code);
  if (!drain_active) begin
    if (!beat.first || beat.col != 0) fail(case_number, "first drained column", 0, int'(beat.col));
    drain_col = 0;
    drain_active = 1'b1;
    bank_hard_count[drain_bank] = 0;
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

  // decisions, and the count of those that differ from the channel
  if (drain_col < first) hard = '0;
  else hard = channel_hard(code, drain_col, llr_mem[case_llr_base[case_number]+drain_col-first]);
  bank_hard_count[drain_bank] += $countones((beat.bits ^ hard) & mask);
  if ((beat.bits & ~mask) != '0)
    fail(case_number, $sformatf("lanes at or above Z set in column %0d", drain_col), 0, $countones(
         beat.bits & ~mask));
  if (drain_col * code_z(code) < int'(code_rec[code].shorten) * Z_HALF) begin
    logic [Z_MAX-1:0] pinned;
    for (int j = 0; j < Z_MAX; j++)
    pinned[j] = drain_col * code_z(code) + j < int'(code_rec[code].shorten) * Z_HALF;
    if ((beat.bits & pinned) != '0)
      fail(case_number, $sformatf("positions below S set in column %0d", drain_col), 0, $countones(
           beat.bits & pinned));
  end
  if (bank_compare[drain_bank]) begin
    expected = x_mem[case_x_base[case_number]+drain_col];
    if (((beat.bits ^ expected) & mask) != '0) begin
      logic [Z_MAX-1:0] wrong;
      int lane;
      wrong = (beat.bits ^ expected) & mask;
      lane  = -1;
      for (int j = Z_MAX - 1; j >= 0; j--) if (wrong[j]) lane = j;
      fail(case_number, $sformatf(
           "decisions in column %0d (first lane %0d, wrong lanes counted)", drain_col, lane), 0,
           $countones(wrong));
    end
  end
  if (beat.last != (drain_col == int'(code_rec[code].n_cols) - 1))
    fail(case_number, $sformatf("last flag at column %0d", drain_col),
         int'(drain_col == int'(code_rec[code].n_cols) - 1), int'(beat.last));
  if (beat.last) begin
    if (bank_compare[drain_bank] && beat.corrected != CORRECTED_W'(case_corrected[case_number]))
      fail(case_number, "corrected count", int'(case_corrected[case_number]), int'(beat.corrected));
    if (beat.corrected != CORRECTED_W'(bank_hard_count[drain_bank]))
      fail(case_number, "corrected count against the drained decisions",
           int'(bank_hard_count[drain_bank]), int'(beat.corrected));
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
