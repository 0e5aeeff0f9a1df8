task automatic drive();
  // stream columns
  for (int s = 0; s < STREAMS; s++) begin
    bit hold = comb_disp_col_valid[s] && !disp_comb_col_ready[s];
    if (!hold) begin
      comb_disp_col_valid[s] <= 1'b0;
      if (!stream_busy[s] && stream_gap[s] > 0) begin
        stream_gap[s]--;
      end else begin
        if (!stream_busy[s] && jobs_started < JOBS * STREAMS) start_job(s);
        if (stream_busy[s] && $urandom_range(
                99
            ) < 85 && !(comb_disp_col_valid[s] && comb_disp_col[s].last)) begin
          comb_disp_col_valid[s] <= 1'b1;
          comb_disp_col[s] <= stream_col(s);
        end
      end
    end
  end

  // decoder models: bank free flags, serial decode per decoder, done and drain
  for (int d = 0; d < DECODERS; d++) begin
    bit current_valid;
    bit current_ready;
    bit current_last;
    bit done_out_valid;
    hdec_done_t done_out;
    bit drain_hold;
    bit drain_out_valid;
    drain_col_t drain_out;

    for (int b = 0; b < HDEC_BANKS; b++) begin
      if (bank_state[d][b] == BANK_RELEASING) begin
        if (bank_timer[d][b] == 0) bank_state[d][b] = BANK_FREE;
        else bank_timer[d][b]--;
      end
    end
    if (decoding[d] < 0 && decode_queue[d].size() > 0) begin
      decoding[d] = decode_queue[d].pop_front();
      bank_state[d][decoding[d]] = BANK_DECODING;
      decode_timer[d] = (d > 0) ? $urandom_range(30, 200) : $urandom_range(8, 120);
      if (job_plan[bank_tag[d][decoding[d]]] == PLAN_DECODE)
        request_abort(bank_tag[d][decoding[d]]);
    end else if (decoding[d] >= 0) begin
      if (decode_timer[d] == 0) begin
        bank_state[d][decoding[d]] = BANK_DONE;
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
      int t = bank_tag[d][b];
      // some aborts meet the result in the cycle it is first offered
      if (job_plan[t] == PLAN_DONE && !done_shown[d][b] && $urandom_range(1) == 1) request_abort(t);
      if (!done_shown[d][b]) job_done_first_cycle[t] = cycle;
      done_shown[d][b] = 1;
      done_out_valid = 1'b1;
      done_out = '{
          bank: HDEC_BANK_W'(b),
          tag: TAG_W'(t),
          converged: job_converged[t] && !bank_stopped[d][b],
          stopped: bank_stopped[d][b],
          iterations: ITER_W'(bank_stopped[d][b] ? 0 : job_iterations[t]),
          initial_weight: SYN_WEIGHT_W'((d > 0) ? 0 : job_initial_weight[t]),
          final_weight: SYN_WEIGHT_W'(job_final_weight[t])
      };
    end

    if (d == 0) begin
      current_valid = hdec_disp_drain_valid;
      current_ready = disp_hdec_drain_ready;
      current_last  = hdec_disp_drain.last;
    end else begin
      current_valid = sdec_disp_drain_valid[d-1];
      current_ready = disp_sdec_drain_ready[d-1];
      current_last  = sdec_disp_drain[d-1].last;
    end
    drain_hold = current_valid && !current_ready;
    drain_out_valid = 1'b0;
    drain_out = '0;
    if (!drain_hold && drain_decoder == d && $urandom_range(
            99
        ) < 80 && !(current_valid && current_last)) begin
      int b = drain_bank;
      int t = bank_tag[d][b];
      int g = job_geom[t];
      logic [Z_MAX-1:0] bits = bank_memory[d][b][drain_col];
      if (drain_col % 3 == 0) bits[(t*7+drain_col)%geom_z(g)] ^= 1'b1;
      job_drained[t][drain_col] = bits;
      drain_out_valid = 1'b1;
      drain_out = '{
          tag: TAG_W'(t),
          code: '{bank: 1'b0, code: CT_CODE_W'(g)},
          geom: '{
              z512: geom_z512[g],
              n_cols: COL_W'(geom_columns[g]),
              m_rows: 4'(geom_rows[g]),
              shorten: SHORTEN_W'(geom_shorten[g])
          },
          first: drain_col == 0,
          last: drain_col == geom_columns[g] - 1,
          col: COL_W'(drain_col),
          bits: bits,
          corrected: CORRECTED_W'(drain_col == geom_columns[g] - 1 ? job_corrected[t] : $urandom)
      };
    end

    if (d == 0) begin
      for (int b = 0; b < HDEC_BANKS; b++)
      hdec_disp_bank_free[b] <= (bank_state[d][b] == BANK_FREE);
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
        sdec_disp_bank_free[d-1][b] <= (bank_state[d][b] == BANK_FREE);
        if (bank_state[d][b] == BANK_LOADING) loading = 1;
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
  if (verdict_at.size() > 0 && verdict_at[0] <= cycle) begin
    int t = verdict_tag.pop_front();
    logic [15:0] f = job_fold[t];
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
    check_expected.push_back('{tag: t, syn_zero: syn_zero, crc_ok: crc_ok, weight: weight,
                             corrected: job_corrected[t], at: cycle + 1});
  end

  // sequencer: aborts and output buffer commands
  seq_disp_abort_valid <= 1'b0;
  if (abort_queue.size() > 0) begin
    int t = abort_queue.pop_front();
    seq_disp_abort_valid <= 1'b1;
    seq_disp_abort_tag   <= TAG_W'(t);
    if (job_abort_cycle[t] < 0) job_abort_cycle[t] = cycle + 1;
    if (live[t] && bank_held[t] && job_load_next[t] == job_first_column[t]) cov_abort_before_load++;
    if (live[t] && job_load_next[t] <= geom_columns[job_geom[t]] - 1) job_abort_in_fill[t] = 1;
    for (int d = 0; d < DECODERS; d++) begin
      for (int b = 0; b < HDEC_BANKS; b++) begin
        if (bank_tag[d][b] == t && (bank_state[d][b] == BANK_QUEUED || bank_state[d][b] == BANK_DECODING) &&
            job_abort_decode_cycle[t] < 0) begin
          job_abort_decode_cycle[t] = cycle;
        end
      end
    end
  end
  if (!(seq_disp_outbuf_valid && !disp_seq_outbuf_ready)) begin
    seq_disp_outbuf_valid <= 1'b0;
    if (outbuf_queue.size() > 0 && outbuf_queue[0].at <= cycle &&
        !(seq_disp_outbuf_valid && disp_seq_outbuf_ready)) begin
      int t = outbuf_queue[0].tag;
      bit pass = job_fold[t][0] | job_fold[t][1];
      pass = pass && (job_fold[t][2] | job_fold[t][3] | job_fold[t][4]);
      seq_disp_outbuf_valid <= 1'b1;
      seq_disp_outbuf <= '{
          tag: TAG_W'(t),
          out_buf: OUT_BUF_W'(outbuf_queue[0].buffer),
          write: pass && job_abort_cycle[t] < 0
      };
    end
  end

  // host write side
  hif_disp_wr_cmd_ready <= ($urandom_range(99) < 50);
  hif_disp_wr_beat_ready <= ($urandom_range(99) < 70);
  hif_wr_done_valid <= 1'b0;
  if (write_done_tag.size() >= 2) cov_two_waiting++;
  if (write_done_at.size() > 0 && write_done_at[0] <= cycle) begin
    int t = write_done_tag.pop_front();
    void'(write_done_at.pop_front());
    hif_wr_done_valid <= 1'b1;
    hif_wr_done <= '{tag: TAG_W'(t), error: 1'b0};
    buffer_held[t] = 0;
    finish_job(t);
  end
endtask
