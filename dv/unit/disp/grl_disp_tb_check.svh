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
    buffer_held[t] = 0;
  end
  for (int s = 0; s < 2; s++) begin
    stream_busy[s] = 0;
    stream_gap[s] = 0;
    stream_waiting[s] = 0;
  end
  for (int d = 0; d < DECODERS; d++) begin
    for (int b = 0; b < HDEC_BANKS; b++) begin
      bank_state[d][b] = BANK_FREE;
      done_shown[d][b] = 0;
    end
    decode_queue[d].delete();
    done_queue[d].delete();
    decoding[d] = -1;
  end
  drain_decoder = -1;
  drain_bank = -1;
  verdict_tag.delete();
  verdict_at.delete();
  outbuf_queue.delete();
  abort_queue.delete();
  decode_expected.delete();
  check_expected.delete();
  write_tag = -1;
  write_done_tag.delete();
  write_done_at.delete();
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
    if ((bank_held[t] || buffer_held[t]) && !disp_seq_tag_busy[t]) begin
      fail($sformatf("tag %0d holds a %s but tag_busy is clear", t, bank_held[t] ? "bank" : "buffer"
           ));
    end
  end
endtask

task automatic sample_and_model();
  // sampled handshakes of this edge, every decoder seen alike
  bit col_take[2];
  bit load_take[DECODERS];
  bit done_take[DECODERS];
  bit done_valid[DECODERS];
  bit cmd_take[DECODERS];
  bit drain_take[DECODERS];
  hdec_load_t load[DECODERS];
  logic [Z_MAX-1:0][LLR_W-1:0] load_llr[DECODERS];
  hdec_done_t done[DECODERS];
  hdec_cmd_t cmd[DECODERS];
  drain_col_t drain[DECODERS];
  bit check_take = disp_chk_col_valid && chk_disp_col_ready;
  bit outbuf_take = seq_disp_outbuf_valid && disp_seq_outbuf_ready;
  bit write_cmd_take = disp_hif_wr_cmd_valid && hif_disp_wr_cmd_ready;
  bit write_beat_take = disp_hif_wr_beat_valid && hif_disp_wr_beat_ready;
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
    if (comb_disp_col_valid[s] && !disp_comb_col_ready[s] && stream_waiting[s] && stream_wait_soft[s] &&
        sdec_disp_bank_free == '0) begin
      cov_soft_wait++;
    end
  end
  if (waiting == 2 && hdec_disp_bank_free == '0) cov_both_wait++;

  // every decoder decoding while a drain runs
  for (int d = 0; d < DECODERS; d++) if (decoding[d] >= 0) decoding_now++;
  if (decoding_now == DECODERS && drain_decoder >= 0) cov_all_busy++;
  if (CORES == 2 && load_take[1] && load_take[DECODERS-1]) cov_cores_loading++;

  // streams
  for (int s = 0; s < STREAMS; s++) begin
    if (col_take[s]) begin
      int t = stream_tag[s];
      last_progress = cycle;
      if (comb_disp_col[s].first) begin
        bank_held[t] = 1;
        cov_stream_grant[s]++;
        stream_waiting[s] = 1;
        stream_wait_soft[s] = job_soft[t];
        stream_passed[s] = 0;
      end
      // abort as the first column is taken, often before a bank is granted, or mid group
      if (job_plan[t] == PLAN_FILL && job_early_abort[t] && comb_disp_col[s].first)
        request_abort(t);
      if (job_plan[t] == PLAN_FILL && stream_column[s] == (job_first_column[t] + geom_columns[job_geom[t]]) / 2) begin
        request_abort(t);
      end
      if (comb_disp_col[s].last) begin
        stream_busy[s] = 0;
        stream_gap[s]  = $urandom_range(0, 6);
      end else begin
        stream_column[s]++;
      end
    end
  end

  // decoder load ports
  for (int d = 0; d < DECODERS; d++) begin
    if (load_take[d]) begin
      int b = load[d].bank;
      int t = load[d].tag;
      if (load[d].first) begin
        if (bank_state[d][b] != BANK_FREE) begin
          fail($sformatf("first column into bank %0d of decoder %0d not free", b, d));
        end
        bank_state[d][b] = BANK_LOADING;
        bank_tag[d][b] = t;
        bank_stopped[d][b] = 0;
        for (int c = 0; c < COLUMNS; c++) bank_memory[d][b][c] = '0;
        if (d > 0) cov_core_groups[d-1]++;
      end else if (bank_state[d][b] != BANK_LOADING || bank_tag[d][b] != t) begin
        fail($sformatf(
             "column of tag %0d into bank %0d of decoder %0d owned by %0d (state %0d)",
             t,
             b,
             d,
             bank_tag[d][b],
             bank_state[d][b]
             ));
      end
      if (!live[t] || job_soft[t] != (d > 0) || load[d].col != COL_W'(job_load_next[t]) ||
          (d == 0 && load[d].hard != job_columns[t][job_load_next[t]]) ||
          (d > 0 && load_llr[d] != job_llr[t][job_load_next[t]]) ||
          load[d].code.code != CT_CODE_W'(job_geom[t]) ||
          load[d].first != (job_load_next[t] == job_first_column[t]) ||
          load[d].last != (job_load_next[t] == geom_columns[job_geom[t]] - 1)) begin
        fail($sformatf(
             "load column mismatch on decoder %0d tag %0d col %0d expected %0d",
             d,
             t,
             load[d].col,
             job_load_next[t]
             ));
      end
      // a soft core decides on the llr signs
      if (d == 0) begin
        bank_memory[d][b][load[d].col] = load[d].hard;
      end else begin
        for (int lane = 0; lane < Z_MAX; lane++) begin
          bank_memory[d][b][load[d].col][lane] = load_llr[d][lane][LLR_W-1];
        end
      end
      // round robin, a waiting stream seeing at most two groups of the other
      // stream start first on the kind of decoder it waits for
      if (load[d].first && live[t]) begin
        stream_waiting[job_stream[t]] = 0;
        for (int o = 0; o < STREAMS; o++) begin
          if (o != job_stream[t] && stream_waiting[o] && stream_wait_soft[o] == job_soft[t]) begin
            stream_passed[o]++;
            if (stream_passed[o] > cov_max_passed) cov_max_passed = stream_passed[o];
            if (stream_passed[o] > 2) fail($sformatf("stream %0d passed over for a bank", o));
          end
        end
      end
      job_load_next[t]++;
      if (load[d].last) begin
        bank_state[d][b] = BANK_QUEUED;
        decode_queue[d].push_back(b);
      end
    end
  end

  // decoder commands
  for (int d = 0; d < DECODERS; d++) begin
    if (cmd_take[d]) begin
      int b = cmd[d].bank;
      int t = bank_tag[d][b];
      case (cmd[d].cmd)
        BANK_CMD_STOP: begin
          cov_stop++;
          if (!(job_error[t] || job_abort_cycle[t] >= 0))
            fail($sformatf("stop for tag %0d never aborted", t));
          case (bank_state[d][b])
            BANK_QUEUED: begin
              int index[$] = decode_queue[d].find_first_index(x) with (x == b);
              if (index.size() > 0) decode_queue[d].delete(index[0]);
              bank_stopped[d][b] = 1;
              bank_state[d][b]   = BANK_DONE;
              done_queue[d].push_back(b);
            end
            BANK_DECODING: begin
              bank_stopped[d][b] = 1;
              decode_timer[d] = decode_timer[d] > 2 ? 2 : decode_timer[d];
            end
            BANK_DONE, BANK_DONE_TAKEN: cov_stop_race++;
            default: fail($sformatf("stop for bank %0d in state %0d", b, bank_state[d][b]));
          endcase
        end
        BANK_CMD_RELEASE: begin
          if (bank_state[d][b] != BANK_DONE_TAKEN)
            fail($sformatf("release of bank %0d in state %0d", b, bank_state[d][b]));
          if (job_drain_expected[t]) fail($sformatf("release of tag %0d that is to be drained", t));
          if (d > 0) cov_soft_released++;
          bank_state[d][b] = BANK_RELEASING;
          bank_timer[d][b] = $urandom_range(0, 2);
          bank_held[t] = 0;
          finish_job(t);
        end
        BANK_CMD_DRAIN: begin
          if (bank_state[d][b] != BANK_DONE_TAKEN)
            fail($sformatf("drain of bank %0d in state %0d", b, bank_state[d][b]));
          if (!job_drain_expected[t])
            fail($sformatf("drain of tag %0d that is not to be drained", t));
          if (drain_decoder >= 0) fail("second drain while one runs");
          bank_state[d][b] = BANK_DRAINING;
          drain_decoder = d;
          drain_bank = b;
          drain_col = 0;
          cov_drain_sources[d]++;
        end
        default: fail("unknown bank command");
      endcase
    end
  end

  // decode results, one taken per cycle over all decoders
  for (int d = 0; d < DECODERS; d++) begin
    if (done_take[d]) begin
      int b = done[d].bank;
      int t = bank_tag[d][b];
      bit discard = done[d].stopped || job_error[t] || aborted_by(t, cycle);
      bit converged_now = done[d].converged && !discard;
      // a soft decode that ran to its end is drained whatever its outcome
      bit drained = (d > 0) ? !discard : converged_now;
      dones++;
      if (job_abort_cycle[t] == cycle && done[d].converged) cov_same_edge_abort++;
      last_progress = cycle;
      if (done_queue[d].size() == 0 || done_queue[d][0] != b) fail("done taken out of order");
      void'(done_queue[d].pop_front());
      if (job_error[t] && !done[d].stopped) fail($sformatf("error group tag %0d was decoded", t));
      if (job_abort_in_fill[t] && !done[d].stopped) begin
        fail($sformatf("group of tag %0d aborted while filling was decoded", t));
      end
      if (job_abort_decode_cycle[t] >= 0 && job_done_first_cycle[t] - job_abort_decode_cycle[t] > 30 &&
          !done[d].stopped) begin
        fail($sformatf("decode of aborted tag %0d was not stopped", t));
      end
      bank_state[d][b] = BANK_DONE_TAKEN;
      done_shown[d][b] = 0;
      job_drain_expected[t] = drained;
      if (drained) begin
        buffer_held[t] = 1;
        cov_converged++;
        if (d > 0 && converged_now) cov_soft_drained_conv++;
        if (d > 0 && !converged_now) cov_soft_drained_limit++;
      end else begin
        cov_failed++;
        if (discard) cov_plan_discard[job_plan[t]]++;
        if (discard && d > 0) cov_soft_plan_discard[job_plan[t]]++;
      end
      if (job_error[t]) cov_error++;
      if (job_error[t] && d > 0) cov_soft_error++;
      decode_expected.push_back('{tag: t, is_soft: d > 0, converged: converged_now,
                                discarded: discard, iterations: done[d].iterations,
                                initial_weight: done[d].initial_weight,
                                final_weight: done[d].final_weight, at: cycle});
    end else if (done_valid[d]) begin
      int t = bank_tag[d][done[d].bank];
      cov_done_held++;
      if (job_plan[t] == PLAN_DONE) request_abort(t);
    end
  end
  if (dones > 1) fail("two decode results taken in one cycle");

  // drain to the dispatcher, only from the decoder that was told to drain
  for (int d = 0; d < DECODERS; d++) begin
    if (drain_take[d]) begin
      int b = drain_bank;
      int t = bank_tag[d][b];
      if (d != drain_decoder) fail($sformatf("drain column taken from decoder %0d", d));
      if (drain[d].last) begin
        bank_state[d][b] = BANK_FREE;
        drain_decoder = -1;
        drain_bank = -1;
        bank_held[t] = 0;
      end else begin
        if (drain_col == 1 && job_plan[t] == PLAN_DRAIN) request_abort(t);
        drain_col++;
      end
    end
  end

  // checker
  if (check_take) begin
    int t = disp_chk_col.tag;
    int c = job_check_next[t];
    int g = job_geom[t];
    if (!live[t] || disp_chk_col.col != COL_W'(c) || disp_chk_col.bits != job_drained[t][c] ||
        disp_chk_col.first != (c == 0) || disp_chk_col.last != (c == geom_columns[g] - 1) ||
        disp_chk_col.geom.n_cols != COL_W'(geom_columns[g])) begin
      fail($sformatf("checker column mismatch tag %0d col %0d expected %0d", t, disp_chk_col.col, c
           ));
    end
    job_fold[t] = fold_col(job_fold[t], disp_chk_col.bits, c);
    job_check_next[t]++;
    if (disp_chk_col.last) begin
      verdict_tag.push_back(t);
      verdict_at.push_back(cycle + $urandom_range(1, 8));
    end
  end

  // dispatcher reports
  if (disp_seq_decode_valid) begin
    if (decode_expected.size() == 0) begin
      fail("unexpected decode report");
    end else begin
      decode_expected_s e = decode_expected.pop_front();
      if (disp_seq_decode.tag != TAG_W'(e.tag) || disp_seq_decode.converged != e.converged ||
          disp_seq_decode.discarded != e.discarded || disp_seq_decode.is_soft != e.is_soft ||
          disp_seq_decode.iterations != ITER_W'(e.iterations) ||
          disp_seq_decode.initial_weight != SYN_WEIGHT_W'(e.initial_weight) ||
          disp_seq_decode.final_weight != SYN_WEIGHT_W'(e.final_weight) || cycle - e.at > 3) begin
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
  foreach (decode_expected[i]) if (cycle - decode_expected[i].at > 3) fail("decode report missing");

  if (disp_seq_check_valid) begin
    if (check_expected.size() == 0) begin
      fail("unexpected check report");
    end else begin
      check_expected_s e = check_expected.pop_front();
      int t = e.tag;
      if (disp_seq_check.tag != TAG_W'(t) || disp_seq_check.syn_zero != e.syn_zero ||
          disp_seq_check.crc_ok != e.crc_ok || disp_seq_check.pass != (e.syn_zero && e.crc_ok) ||
          disp_seq_check.weight != SYN_WEIGHT_W'(e.weight) ||
          disp_seq_check.corrected != CORRECTED_W'(e.corrected) || cycle - e.at > 3) begin
        fail($sformatf("check report mismatch tag %0d", t));
      end
      if (job_plan[t] == PLAN_CHECKED) request_abort(t);
      outbuf_queue.push_back('{tag: t, buffer: disp_seq_check.out_buf, write: 0,
                             at: cycle + $urandom_range(1, 12)});
    end
  end
  foreach (check_expected[i]) if (cycle - check_expected[i].at > 3) fail("check report missing");

  // sequencer output buffer command
  if (outbuf_take) begin
    int t = seq_disp_outbuf.tag;
    void'(outbuf_queue.pop_front());
    last_progress = cycle;
    if (seq_disp_outbuf.write) begin
      job_write[t] = 1;
      cov_writes++;
    end else begin
      cov_free_cmd++;
      buffer_held[t] = 0;
      finish_job(t);
    end
  end

  // host write side
  if (write_cmd_take) begin
    int t = disp_hif_wr_cmd.tag;
    if (write_tag >= 0) fail("write command before the last beat of the previous one");
    if (!job_write[t]) fail($sformatf("write command for tag %0d not commanded", t));
    if (disp_hif_wr_cmd.beats != OUT_BEAT_W'(info_bits(job_geom[t]) / AXI_DATA_W)) begin
      fail($sformatf(
           "write of tag %0d has %0d beats, expected %0d",
           t,
           disp_hif_wr_cmd.beats,
           info_bits(
               job_geom[t]
           ) / AXI_DATA_W
           ));
    end
    write_tag = t;
    write_beats_left = info_bits(job_geom[t]) / AXI_DATA_W;
    write_beat_index = 0;
  end else if (write_beat_take) begin
    if (write_tag < 0) begin
      fail("write beat without a command");
    end else begin
      last_progress = cycle;
      if (disp_hif_wr_beat.data != payload_beat(write_tag, write_beat_index)) begin
        fail($sformatf("payload beat %0d of tag %0d differs", write_beat_index, write_tag));
      end
      if (disp_hif_wr_beat.last != (write_beats_left == 1)) begin
        fail($sformatf("last flag wrong on beat %0d of tag %0d", write_beat_index, write_tag));
      end
      write_beat_index++;
      write_beats_left--;
      if (write_beats_left == 0) begin
        write_done_tag.push_back(write_tag);
        // long write responses let both buffers wait for their done
        write_done_at.push_back(cycle + ($urandom_range(99) < 70 ? $urandom_range(1, 25
                                ) : $urandom_range(50, 300)));
        write_tag = -1;
      end
    end
  end
  if (write_cmd_take && write_beat_take) fail("beat offered together with its command");

  // finished jobs must drop tag_busy within a few cycles
  for (int t = 0; t < TAGS; t++) begin
    if (live[t] && job_finished[t]) begin
      if (disp_seq_tag_busy[t]) begin
        job_finish_wait[t]++;
        if (job_finish_wait[t] > 4) begin
          fail($sformatf("tag %0d still busy after all its resources were released", t));
          job_finish_wait[t] = -1000;
        end
      end else if (job_free_delay[t] > 0) begin
        job_free_delay[t]--;
      end else begin
        live[t] = 0;
        jobs_done++;
        last_progress = cycle;
      end
    end
  end

  drive();
endtask
