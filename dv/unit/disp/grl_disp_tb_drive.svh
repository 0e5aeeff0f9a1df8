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
    if (!drain_hold && drain_dec == d && $urandom_range(99) < 80 && !(cur_valid && cur_last)) begin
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
